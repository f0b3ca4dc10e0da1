module zk_demap_soft
  import zk_pkg::*;
  import zk_demap_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic           i_valid,
    output logic           o_ready,
    input  zk_demap_item_t i_item,
    input  logic           i_live,
    input  zk_cell_t       i_cell,
    input  zk_cell_t       i_prev,

    input logic [DEMAP_LAYERS-1:0] i_restart,
    input zk_quadrant_t [DQPSK_ENTRIES-1:0] i_quadrant,

    output logic                               o_valid,
    input  logic                               i_ready,
    output zk_demap_item_t                     o_item,
    output logic                               o_live,
    output zk_llr_t        [CELL_BITS_MAX-1:0] o_llr,

    output logic o_dqpsk_pending,
    output logic o_qam64_pending,
    output logic o_busy
);

  // stages: products, z, diagonals, maxima and qam terms, deltas, odd-code factor, weights
  localparam int STAGES = 7;
  localparam int ST_PRODUCT = 0;
  localparam int ST_Z = 1;
  localparam int ST_DIAG = 2;
  localparam int ST_MAX = 3;
  localparam int ST_DELTA = 4;
  localparam int ST_SCALE = 5;
  localparam int ST_WEIGHT = 6;

  localparam int AXIS_W = CELL_IQ_W + 1;
  localparam int TERM_W = CELL_IQ_W + 2;
  localparam int Z_W = PRODUCT_W + 1;
  localparam logic [AXIS_W-1:0] GRID_QPSK = 32;
  localparam logic [AXIS_W-1:0] GRID_16QAM = 32;
  localparam logic [AXIS_W-1:0] GRID_64QAM = 16;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [Z_W-1:0] z_t;
  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic [DELTA_W-1:0] delta_t;

  // stage control
  logic [STAGES-1:0] valid_r;
  logic [STAGES-1:0] live_r;
  logic [STAGES-1:0] move;
  logic [STAGES-1:0] load;
  zk_demap_item_t item_r[STAGES];
  logic [CELL_CSI_W-1:0] weight_r[STAGES-1];

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_move
    if (stage == STAGES - 1) begin : g_last
      assign move[stage] = valid_r[stage] && i_ready;
    end else begin : g_inner
      assign move[stage] = valid_r[stage] && (!valid_r[stage+1] || move[stage+1]);
    end
    if (stage == 0) begin : g_first
      assign load[stage] = i_valid && o_ready;
    end else begin : g_next
      assign load[stage] = move[stage-1];
    end
  end

  assign o_ready = !valid_r[0] || move[0];

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[stage] <= 1'b0;
      end else if (load[stage] || move[stage]) begin
        valid_r[stage] <= load[stage];
      end
    end

    // a restart kills the layer's cells in every stage
    zk_demap_item_t item_in;
    logic live_in;
    if (stage == 0) begin : g_first
      assign item_in = i_item;
      assign live_in = i_live;
    end else begin : g_next
      assign item_in = item_r[stage-1];
      assign live_in = live_r[stage-1];
    end

    always_ff @(posedge i_clk) begin
      if (load[stage]) begin
        item_r[stage] <= item_in;
        live_r[stage] <= live_in && !restart_of(item_in.tag.layer, i_restart);
      end else if (valid_r[stage] && restart_of(item_r[stage].tag.layer, i_restart)) begin
        live_r[stage] <= 1'b0;
      end
    end
  end

  // weight, 0 for an erased cell
  logic [CELL_CSI_W-1:0] weight_in;
  logic is_dqpsk_in;

  assign is_dqpsk_in = (i_item.modulation == MOD_DQPSK);

  always_comb begin
    weight_in = i_cell.csi;
    if (is_dqpsk_in && i_prev.csi < weight_in) begin
      weight_in = i_prev.csi;
    end
    if (!i_item.tag.valid || (is_dqpsk_in && !i_item.has_reference)) begin
      weight_in = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load[0]) begin
      weight_r[0] <= weight_in;
    end
    for (int stage = 1; stage < STAGES - 1; stage++) begin
      if (load[stage]) begin
        weight_r[stage] <= weight_r[stage-1];
      end
    end
  end

  // cell carried to the qam stages
  zk_cell_t cell_r[ST_DIAG+1];

  always_ff @(posedge i_clk) begin
    if (load[0] && !is_dqpsk_in) begin
      cell_r[0] <= i_cell;
    end
  end

  for (genvar stage = 1; stage <= ST_DIAG; stage++) begin : g_cell
    always_ff @(posedge i_clk) begin
      if (load[stage] && item_r[stage-1].modulation != MOD_DQPSK) begin
        cell_r[stage] <= cell_r[stage-1];
      end
    end
  end

  // qam axis terms: delta = 4 g k (w - t g) with w = |v| and k, t from the region of w
  // the magnitude of w - t g is taken in the next stage to keep the region select short
  typedef struct packed {
    logic [AXIS_BITS_MAX-1:0][2:0]        k;
    logic [AXIS_BITS_MAX-1:0][TERM_W-1:0] term;
    logic [AXIS_BITS_MAX-1:0]             negative;
  } axis_term_t;

  function automatic axis_term_t axis_terms(input logic signed [CELL_IQ_W-1:0] value,
                                            input zk_mod_e modulation);
    axis_term_t result;
    logic [AXIS_W-1:0] w;
    logic [AXIS_W-1:0] grid;
    logic [AXIS_BITS_MAX-1:0][3:0] t;
    logic [AXIS_BITS_MAX-1:0] k_negative;
    logic signed [TERM_W-1:0] e;
    w = value[CELL_IQ_W-1] ? unsigned'(-{value[CELL_IQ_W-1], value}) : AXIS_W'(unsigned'(value));
    grid = (modulation == MOD_64QAM) ? GRID_64QAM : (modulation == MOD_16QAM) ? GRID_16QAM :
        GRID_QPSK;
    result = '0;
    t = '0;
    k_negative = '0;
    result.k[0] = 3'd1;
    if (modulation == MOD_16QAM) begin
      if (w >= 2 * grid) begin
        result.k[0] = 3'd2;
        t[0] = 4'd1;
      end
      result.k[1] = 3'd1;
      t[1] = 4'd2;
    end else if (modulation == MOD_64QAM) begin
      if (w >= 6 * grid) begin
        result.k[0] = 3'd4;
        t[0] = 4'd3;
        result.k[1] = 3'd2;
        t[1] = 4'd5;
      end else if (w >= 4 * grid) begin
        result.k[0] = 3'd3;
        t[0] = 4'd2;
        result.k[1] = 3'd1;
        t[1] = 4'd4;
      end else if (w >= 2 * grid) begin
        result.k[0] = 3'd2;
        t[0] = 4'd1;
        result.k[1] = 3'd1;
        t[1] = 4'd4;
      end else begin
        result.k[1] = 3'd2;
        t[1] = 4'd3;
      end
      result.k[2] = 3'd1;
      if (w >= 4 * grid) begin
        t[2] = 4'd6;
      end else begin
        t[2] = 4'd2;
        k_negative[2] = 1'b1;
      end
    end
    for (int bit_index = 0; bit_index < AXIS_BITS_MAX; bit_index++) begin
      e = signed'(TERM_W'(w)) - signed'(TERM_W'(AXIS_W'(t[bit_index]) * grid));
      result.term[bit_index] = unsigned'(e);
      result.negative[bit_index] = e[TERM_W-1] ^ k_negative[bit_index];
    end
    // the first bit's delta is odd in v
    result.negative[0] = result.negative[0] ^ value[CELL_IQ_W-1];
    return result;
  endfunction

  axis_term_t [1:0] terms_r;
  logic qam_terms;

  assign qam_terms = load[ST_MAX] && item_r[ST_DIAG].modulation != MOD_DQPSK;

  always_ff @(posedge i_clk) begin
    if (qam_terms) begin
      terms_r[0] <= axis_terms(cell_r[ST_DIAG].i, item_r[ST_DIAG].modulation);
      terms_r[1] <= axis_terms(cell_r[ST_DIAG].q, item_r[ST_DIAG].modulation);
    end
  end

  // dqpsk products
  product_t [3:0] product_r;

  always_ff @(posedge i_clk) begin
    if (load[ST_PRODUCT] && is_dqpsk_in) begin
      product_r[0] <= i_cell.i * i_prev.i;
      product_r[1] <= i_cell.q * i_prev.q;
      product_r[2] <= i_cell.q * i_prev.i;
      product_r[3] <= i_cell.i * i_prev.q;
    end
  end

  // z = y conj(y_prev)
  z_t z_i_r;
  z_t z_q_r;

  always_ff @(posedge i_clk) begin
    if (load[ST_Z] && item_r[ST_PRODUCT].modulation == MOD_DQPSK) begin
      z_i_r <= Z_W'(product_r[0]) + Z_W'(product_r[1]);
      z_q_r <= Z_W'(product_r[2]) - Z_W'(product_r[3]);
    end
  end

  // dqpsk diagonals a = zI + zQ and b = zI - zQ, with their negatives, by quadrant
  corr_t [3:0] diag_r;
  logic dqpsk_diag;

  assign dqpsk_diag = load[ST_DIAG] && item_r[ST_Z].modulation == MOD_DQPSK;

  always_ff @(posedge i_clk) begin
    if (dqpsk_diag) begin
      diag_r[0] <= CORR_W'(z_i_r) + CORR_W'(z_q_r);
      diag_r[1] <= -CORR_W'(z_i_r) + CORR_W'(z_q_r);
      diag_r[2] <= -CORR_W'(z_i_r) - CORR_W'(z_q_r);
      diag_r[3] <= CORR_W'(z_i_r) - CORR_W'(z_q_r);
    end
  end

  // best point with the bit at 0 and at 1, per bit
  corr_t [1:0] best_zero_r;
  corr_t [1:0] best_one_r;

  function automatic corr_t larger(input corr_t first, input corr_t second);
    return (first > second) ? first : second;
  endfunction

  always_ff @(posedge i_clk) begin
    corr_t [DQPSK_ENTRIES-1:0] u;
    if (load[ST_MAX] && item_r[ST_DIAG].modulation == MOD_DQPSK) begin
      for (int index = 0; index < DQPSK_ENTRIES; index++) begin
        u[index] = diag_r[i_quadrant[index]];
      end
      best_zero_r[0] <= larger(u[0], u[1]);
      best_one_r[0]  <= larger(u[2], u[3]);
      best_zero_r[1] <= larger(u[0], u[2]);
      best_one_r[1]  <= larger(u[1], u[3]);
    end
  end

  // magnitude and sign of delta for every bit, in cell bit order
  delta_t [CELL_BITS_MAX-1:0] mag_r;
  logic   [CELL_BITS_MAX-1:0] negative_r;

  function automatic logic [TERM_W-1:0] term_magnitude(input logic [TERM_W-1:0] term);
    return term[TERM_W-1] ? -term : term;
  endfunction

  always_ff @(posedge i_clk) begin
    logic signed [CORR_W:0] difference;
    logic [TERM_W+2:0] scaled;
    if (load[ST_DELTA]) begin
      if (item_r[ST_MAX].modulation == MOD_DQPSK) begin
        mag_r <= '0;
        negative_r <= '0;
        for (int bit_index = 0; bit_index < 2; bit_index++) begin
          difference = (CORR_W + 1)'(best_zero_r[bit_index]) - (CORR_W + 1)'(best_one_r[bit_index]);
          mag_r[bit_index] <= difference[CORR_W] ? unsigned'(-difference) : unsigned'(difference);
          negative_r[bit_index] <= difference[CORR_W];
        end
      end else begin
        for (int bit_index = 0; bit_index < CELL_BITS_MAX; bit_index++) begin
          scaled = (TERM_W + 3)'(term_magnitude(terms_r[bit_index%2].term[bit_index/2])) *
              (TERM_W + 3)'(terms_r[bit_index%2].k[bit_index/2]);
          // 2^(18 - R) x 4 G
          mag_r[bit_index] <= (item_r[ST_MAX].modulation == MOD_64QAM) ? DELTA_W'(scaled) << 9 :
              DELTA_W'(scaled) << 8;
          negative_r[bit_index] <= terms_r[bit_index%2].negative[bit_index/2];
        end
      end
    end
  end

  // factor of an odd code, sqrt(2) as 181 / 128
  localparam int FACTOR_W = 8;
  localparam int SCALED_W = DELTA_W + FACTOR_W;
  localparam logic [FACTOR_W-1:0] FACTOR_EVEN = 8'd128;
  localparam logic [FACTOR_W-1:0] FACTOR_ODD = 8'd181;

  logic [SCALED_W-1:0] scaled_r[CELL_BITS_MAX];
  logic [CELL_BITS_MAX-1:0] scaled_negative_r;

  always_ff @(posedge i_clk) begin
    if (load[ST_SCALE]) begin
      for (int bit_index = 0; bit_index < CELL_BITS_MAX; bit_index++) begin
        scaled_r[bit_index] <= SCALED_W'(mag_r[bit_index]) *
            SCALED_W'(weight_r[ST_DELTA][0] ? FACTOR_ODD : FACTOR_EVEN);
      end
      scaled_negative_r <= negative_r;
    end
  end

  // weighting by 2^(c >> 1), rounding and saturation
  function automatic zk_llr_t weigh(input logic [SCALED_W-1:0] magnitude, input logic negative,
                                    input logic [CELL_CSI_W-1:0] weight);
    logic [SCALED_W-1:0] scaled;
    logic [LLR_W-2:0] m;
    scaled = magnitude >> (DELTA_SHIFT - int'(weight[CELL_CSI_W-1:1]));
    if (weight == '0) begin
      m = '0;
    end else if (int'(scaled) >= 2 * LLR_MAX - 1) begin
      m = (LLR_W - 1)'(LLR_MAX);
    end else begin
      m = (LLR_W - 1)'((scaled + 1'b1) >> 1);
    end
    return negative ? zk_llr_t'(-$signed({1'b0, m})) : zk_llr_t'({1'b0, m});
  endfunction

  zk_llr_t [CELL_BITS_MAX-1:0] llr_r;

  always_ff @(posedge i_clk) begin
    if (load[ST_WEIGHT]) begin
      for (int bit_index = 0; bit_index < CELL_BITS_MAX; bit_index++) begin
        llr_r[bit_index] <= weigh(scaled_r[bit_index], scaled_negative_r[bit_index],
                                  weight_r[ST_SCALE]);
      end
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_item  = item_r[STAGES-1];
  assign o_live  = live_r[STAGES-1];
  assign o_llr   = llr_r;

  // table users inside the pipeline
  always_comb begin
    o_dqpsk_pending = 1'b0;
    o_qam64_pending = 1'b0;
    for (int stage = 0; stage < STAGES; stage++) begin
      if (valid_r[stage] && item_r[stage].modulation == MOD_DQPSK) begin
        o_dqpsk_pending = 1'b1;
      end
      if (valid_r[stage] && item_r[stage].modulation == MOD_64QAM) begin
        o_qam64_pending = 1'b1;
      end
    end
  end

  assign o_busy = (valid_r != '0);

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_ready) |=> (o_valid && $stable(
      o_llr
  ) && $stable(
      o_item
  )));
  a_llr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> (o_llr[0] != -8 && o_llr[1] != -8 && o_llr[2] != -8 &&
                   o_llr[3] != -8 && o_llr[4] != -8 && o_llr[5] != -8));
`endif

endmodule
