module zk_rs_bm
  import zk_rs_pkg::*;
#(
    parameter  int LAYERS  = zk_build_pkg::LAYERS,
    localparam int LAYER_W = (LAYERS > 1) ? $clog2(LAYERS) : 1
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic       [ LAYERS-1:0] i_done,
    // the layer's previous result has gone to the output
    input  logic       [ LAYERS-1:0] i_free,
    input  syndromes_t               i_syndromes[LAYERS],
    input  cw_meta_t                 i_meta     [LAYERS],
    output logic       [ LAYERS-1:0] o_take,
    // one-cycle result
    output logic                     o_valid,
    output logic       [LAYER_W-1:0] o_layer,
    output locator_t                 o_lambda,
    output evaluator_t               o_omega,
    output logic                     o_fits,
    output logic       [        3:0] o_errors,
    output cw_meta_t                 o_meta,
    output logic                     o_busy
);

  localparam int CELLS = 3 * RS_T + 1;
  localparam int ITER_W = $clog2(RS_PARITY + 1);
  localparam int K_W = 6;

  localparam logic signed [K_W-1:0] K_ONE = 1;
  localparam logic signed [K_W-1:0] K_PARITY = K_W'(RS_PARITY);

  typedef gf_t [CELLS-1:0] cells_t;

  // reformulated inversion-free berlekamp-massey, one iteration per clock
  cells_t delta_r;
  cells_t theta_r;
  gf_t gamma_r;
  logic signed [K_W-1:0] k_r;
  logic [ITER_W-1:0] iter_r;
  logic busy_r;
  logic [LAYER_W-1:0] layer_r;
  cw_meta_t meta_r;
  logic [LAYER_W-1:0] last_r;

  logic start;
  logic [LAYERS-1:0] eligible;
  logic [LAYER_W-1:0] pick;
  logic finish;
  logic step;

  cells_t delta_in;
  cells_t theta_in;
  gf_t gamma_in;
  logic signed [K_W-1:0] k_in;
  cells_t delta_nxt;
  cells_t theta_nxt;
  gf_t gamma_nxt;
  logic signed [K_W-1:0] k_nxt;
  gf_t discrepancy;
  cells_t delta_shift;
  logic swap;

  // a layer holds one result, so its next codeword waits until the last one is being sent
  for (genvar layer_index = 0; layer_index < LAYERS; layer_index++) begin : g_eligible
    assign eligible[layer_index] = i_done[layer_index] && i_free[layer_index] &&
        !(busy_r && (layer_r == LAYER_W'(unsigned'(layer_index))));
  end

  // round-robin pick after the layer served last
  always_comb begin
    pick = last_r;
    for (int offset = LAYERS; offset >= 1; offset--) begin
      int candidate;
      candidate = int'(last_r) + offset;
      if (candidate >= LAYERS) candidate = candidate - LAYERS;
      if (eligible[candidate]) pick = LAYER_W'(unsigned'(candidate));
    end
  end

  assign finish = busy_r && (iter_r == ITER_W'(unsigned'(RS_PARITY)));
  assign start  = (|eligible) && (!busy_r || finish);
  assign step   = start || (busy_r && !finish);

  // initial cells are the syndromes, with the top cell of theta and delta at one
  always_comb begin
    if (start) begin
      delta_in = '0;
      for (int index = 0; index < RS_PARITY; index++) delta_in[index] = i_syndromes[pick][index];
      delta_in[CELLS-1] = 8'h01;
      theta_in = delta_in;
      gamma_in = 8'h01;
      k_in = '0;
    end else begin
      delta_in = delta_r;
      theta_in = theta_r;
      gamma_in = gamma_r;
      k_in = k_r;
    end
  end

  assign discrepancy = delta_in[0];
  assign swap = (discrepancy != '0) && (k_in >= 0);

  assign delta_shift = cells_t'({8'h00, delta_in[CELLS-1:1]});

  always_comb begin
    for (int index = 0; index < CELLS; index++) begin
      delta_nxt[index] = gf_mul(gamma_in, delta_shift[index]) ^
          gf_mul(discrepancy, theta_in[index]);
      theta_nxt[index] = swap ? delta_shift[index] : theta_in[index];
    end
    gamma_nxt = swap ? discrepancy : gamma_in;
    k_nxt = swap ? -k_in - K_ONE : k_in + K_ONE;
  end

  // Every codeword loads these cells when it starts, yet they are reset. The netlist merges the
  // load with the iteration logic, and from an unknown state its first start left cells unknown.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delta_r <= '0;
      theta_r <= '0;
      gamma_r <= '0;
      k_r     <= '0;
    end else if (step) begin
      delta_r <= delta_nxt;
      theta_r <= theta_nxt;
      gamma_r <= gamma_nxt;
      k_r     <= k_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      layer_r <= pick;
      meta_r  <= i_meta[pick];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      iter_r <= '0;
      last_r <= '0;
    end else begin
      if (start) begin
        busy_r <= 1'b1;
        iter_r <= ITER_W'(unsigned'(1));
        last_r <= pick;
      end else if (finish) begin
        busy_r <= 1'b0;
        iter_r <= '0;
      end else if (busy_r) begin
        iter_r <= iter_r + ITER_W'(unsigned'(1));
      end
    end
  end

  for (genvar layer_index = 0; layer_index < LAYERS; layer_index++) begin : g_take
    assign o_take[layer_index] = start && (pick == LAYER_W'(unsigned'(layer_index)));
  end

  // lambda sits in cells t..2t and omega in cells 0..t-1, the locator length is (2t - k) / 2
  assign o_valid = finish;
  assign o_busy  = busy_r;
  assign o_layer = layer_r;
  assign o_meta  = meta_r;
  always_comb begin
    for (int index = 0; index <= RS_T; index++) o_lambda[index] = delta_r[RS_T+index];
    for (int index = 0; index < RS_T; index++) o_omega[index] = delta_r[index];
  end
  assign o_fits   = k_r >= 0;
  // k is even after 2t iterations, so the length is t - k / 2
  assign o_errors = 4'(unsigned'(RS_T)) - 4'(k_r[K_W-1:1]);

`ifndef SYNTHESIS
  a_k_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r |-> (k_r <= K_PARITY) && (k_r >= -K_PARITY));
  a_take_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_take));
`endif

endmodule
