module zk_fdi_mer
  import zk_pkg::*;
  import zk_fdi_pkg::*;
#(
    parameter int LAYERS = zk_build_pkg::LAYERS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                       i_valid,
    input logic signed [MER_IQ_W-1:0] i_cell_i,
    input logic signed [MER_IQ_W-1:0] i_cell_q,
    input zk_mod_e                    i_modulation,
    input zk_layer_e                  i_layer,

    output logic [MER_VALUE_W-1:0] o_mer [LAYERS_MAX],
    output logic                   o_busy
);

  localparam int AXIS_W = MER_IQ_W + 1;
  localparam int SQUARE_W = 2 * MER_IQ_W - 2;
  localparam int ERR_W = SQUARE_W + 1;
  localparam int ACC_W = ERR_W + MER_CELLS_LOG2;
  localparam int TALLY_W = MER_CELLS_LOG2;
  localparam int INDEX_W = $clog2(ACC_W);
  localparam int MANT_W = 6;
  localparam int LG_W = 15;
  localparam int DIFF_W = LG_W + 1;
  localparam int DB_W = 25;

  typedef logic signed [AXIS_W-1:0] axis_t;

  // distance to the nearest grid point on one axis
  function automatic axis_t axis_error(input logic signed [MER_IQ_W-1:0] value,
                                       input zk_mod_e modulation);
    axis_t wide;
    axis_t level;
    axis_t error;
    wide = AXIS_W'(value);
    // a value within the 8-bit cell range keeps the level within the outermost points, so
    // no clamp is needed
    case (modulation)
      MOD_64QAM: begin
        level = ((wide >>> (5 + MER_FRAC_W)) <<< 1) + axis_t'(1);
        error = wide - (level <<< (4 + MER_FRAC_W));
      end
      MOD_16QAM: begin
        level = ((wide >>> (6 + MER_FRAC_W)) <<< 1) + axis_t'(1);
        error = wide - (level <<< (5 + MER_FRAC_W));
      end
      MOD_DQPSK, MOD_QPSK, MOD_NONE: begin
        level = wide[AXIS_W-1] ? -axis_t'(1) : axis_t'(1);
        error = wide - (level <<< (5 + MER_FRAC_W));
      end
      default: begin
        level = wide[AXIS_W-1] ? -axis_t'(1) : axis_t'(1);
        error = wide - (level <<< (5 + MER_FRAC_W));
      end
    endcase
    return error;
  endfunction

  function automatic logic [INDEX_W-1:0] msb_index(input logic [ACC_W-1:0] value);
    logic [INDEX_W-1:0] index;
    index = '0;
    for (int bit_pos = 0; bit_pos < ACC_W; bit_pos++) begin
      if (value[bit_pos]) index = INDEX_W'(unsigned'(bit_pos));
    end
    return index;
  endfunction

  function automatic logic [MER_C_W-1:0] mer_constant(input zk_mod_e modulation);
    logic [MER_C_W-1:0] constant;
    case (modulation)
      MOD_16QAM: constant = MER_C_16QAM;
      MOD_64QAM: constant = MER_C_64QAM;
      MOD_DQPSK, MOD_QPSK, MOD_NONE: constant = MER_C_QPSK;
      default: constant = MER_C_QPSK;
    endcase
    return constant;
  endfunction

  // input register
  logic in_valid_r;
  logic signed [MER_IQ_W-1:0] in_i_r;
  logic signed [MER_IQ_W-1:0] in_q_r;
  zk_mod_e in_mod_r;
  zk_layer_e in_layer_r;

  // errors and squares
  logic err_valid_r;
  axis_t err_i_r;
  axis_t err_q_r;
  zk_layer_e err_layer_r;
  zk_mod_e err_mod_r;
  logic square_valid_r;
  logic [SQUARE_W-1:0] square_i_r;
  logic [SQUARE_W-1:0] square_q_r;
  zk_layer_e square_layer_r;
  zk_mod_e square_mod_r;
  logic sum_valid_r;
  logic [ERR_W-1:0] sum_r;
  zk_layer_e sum_layer_r;
  zk_mod_e sum_mod_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      err_valid_r <= 1'b0;
      square_valid_r <= 1'b0;
      sum_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
      err_valid_r <= in_valid_r;
      square_valid_r <= err_valid_r;
      sum_valid_r <= square_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      in_i_r <= i_cell_i;
      in_q_r <= i_cell_q;
      in_mod_r <= i_modulation;
      in_layer_r <= i_layer;
    end
    if (in_valid_r) begin
      err_i_r <= axis_error(in_i_r, in_mod_r);
      err_q_r <= axis_error(in_q_r, in_mod_r);
      err_layer_r <= in_layer_r;
      err_mod_r <= in_mod_r;
    end
    if (err_valid_r) begin
      square_i_r <= SQUARE_W'(unsigned'((2 * AXIS_W)'(err_i_r * err_i_r)));
      square_q_r <= SQUARE_W'(unsigned'((2 * AXIS_W)'(err_q_r * err_q_r)));
      square_layer_r <= err_layer_r;
      square_mod_r <= err_mod_r;
    end
    if (square_valid_r) begin
      sum_r <= ERR_W'(square_i_r) + ERR_W'(square_q_r);
      sum_layer_r <= square_layer_r;
      sum_mod_r <= square_mod_r;
    end
  end

  // accumulation per layer
  logic [ACC_W-1:0] acc_r[LAYERS_MAX];
  logic [TALLY_W-1:0] count_r[LAYERS_MAX];
  logic sum_taken;
  logic done_valid_r;
  logic [ACC_W-1:0] done_sum_r;
  zk_layer_e done_layer_r;
  zk_mod_e done_mod_r;

  assign sum_taken = sum_valid_r && int'(sum_layer_r) < LAYERS;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int layer = 0; layer < LAYERS_MAX; layer++) begin
        acc_r[layer]   <= '0;
        count_r[layer] <= '0;
      end
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= 1'b0;
      if (sum_taken) begin
        if (count_r[sum_layer_r] == '1) begin
          acc_r[sum_layer_r] <= '0;
          done_valid_r <= 1'b1;
        end else begin
          acc_r[sum_layer_r] <= acc_r[sum_layer_r] + ACC_W'(sum_r);
        end
        count_r[sum_layer_r] <= count_r[sum_layer_r] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (sum_taken && count_r[sum_layer_r] == '1) begin
      done_sum_r   <= acc_r[sum_layer_r] + ACC_W'(sum_r);
      done_layer_r <= sum_layer_r;
      done_mod_r   <= sum_mod_r;
    end
  end

  // log2 of the error sum, then the dB value
  logic log_valid_r;
  logic [INDEX_W-1:0] log_n_r;
  logic log_zero_r;
  logic [ACC_W-1:0] log_sum_r;
  zk_layer_e log_layer_r;
  zk_mod_e log_mod_r;
  logic mant_valid_r;
  logic [INDEX_W-1:0] mant_n_r;
  logic [MANT_W-1:0] mant_r;
  logic mant_zero_r;
  zk_layer_e mant_layer_r;
  zk_mod_e mant_mod_r;
  logic lg_valid_r;
  logic [LG_W-1:0] lg_r;
  logic lg_zero_r;
  zk_layer_e lg_layer_r;
  zk_mod_e lg_mod_r;
  logic diff_valid_r;
  logic signed [DIFF_W-1:0] diff_r;
  logic diff_zero_r;
  zk_layer_e diff_layer_r;
  logic db_valid_r;
  logic signed [DB_W-1:0] db_r;
  logic db_zero_r;
  zk_layer_e db_layer_r;

  // only the six bits below the leading one are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ACC_W-1:0] log_normalized;
  /* verilator lint_on UNUSEDSIGNAL */
  assign log_normalized = log_sum_r << (INDEX_W'(unsigned'(ACC_W - 1)) - log_n_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_valid_r  <= 1'b0;
      mant_valid_r <= 1'b0;
      lg_valid_r   <= 1'b0;
      diff_valid_r <= 1'b0;
      db_valid_r   <= 1'b0;
    end else begin
      log_valid_r  <= done_valid_r;
      mant_valid_r <= log_valid_r;
      lg_valid_r   <= mant_valid_r;
      diff_valid_r <= lg_valid_r;
      db_valid_r   <= diff_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_valid_r) begin
      log_n_r <= msb_index(done_sum_r);
      log_zero_r <= (done_sum_r == '0);
      log_sum_r <= done_sum_r;
      log_layer_r <= done_layer_r;
      log_mod_r <= done_mod_r;
    end
    if (log_valid_r) begin
      mant_n_r <= log_n_r;
      mant_r <= log_normalized[ACC_W-2-:MANT_W];
      mant_zero_r <= log_zero_r;
      mant_layer_r <= log_layer_r;
      mant_mod_r <= log_mod_r;
    end
    if (mant_valid_r) begin
      lg_r <= LG_W'({mant_n_r, 8'd0}) + LG_W'(MER_LOG_MANTISSA[mant_r]);
      lg_zero_r <= mant_zero_r;
      lg_layer_r <= mant_layer_r;
      lg_mod_r <= mant_mod_r;
    end
    if (lg_valid_r) begin
      diff_r <= $signed({2'b0, mer_constant(lg_mod_r)}) - $signed({1'b0, lg_r});
      diff_zero_r <= lg_zero_r;
      diff_layer_r <= lg_layer_r;
    end
    if (diff_valid_r) begin
      db_r <= DB_W'(diff_r) * DB_W'($signed({1'b0, MER_DB_PER_LOG2}));
      db_zero_r <= diff_zero_r;
      db_layer_r <= diff_layer_r;
    end
  end

  // register per layer, C is at most 8,548 and Lg is never negative, so no value passes 65535
  logic [MER_VALUE_W-1:0] mer_r[LAYERS_MAX];
  logic signed [DB_W-1:0] db_rounded;
  assign db_rounded = (db_r + signed'(DB_W'(128))) >>> 8;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int layer = 0; layer < LAYERS_MAX; layer++) mer_r[layer] <= '0;
    end else if (db_valid_r) begin
      if (db_zero_r) mer_r[db_layer_r] <= '1;
      else if (db_rounded < 0) mer_r[db_layer_r] <= '0;
      else mer_r[db_layer_r] <= MER_VALUE_W'(unsigned'(db_rounded));
    end
  end

  assign o_mer = mer_r;

  assign o_busy = in_valid_r || err_valid_r || square_valid_r || sum_valid_r || done_valid_r
      || log_valid_r || mant_valid_r || lg_valid_r || diff_valid_r || db_valid_r;

`ifndef SYNTHESIS
  a_layer_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> int'(i_layer) < LAYERS);
  a_coherent_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (i_modulation == MOD_QPSK || i_modulation == MOD_16QAM
      || i_modulation == MOD_64QAM));
`endif

endmodule
