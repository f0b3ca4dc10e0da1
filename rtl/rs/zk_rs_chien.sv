module zk_rs_chien
  import zk_rs_pkg::*;
#(
    parameter  int LAYERS  = zk_build_pkg::LAYERS,
    localparam int LAYER_W = (LAYERS > 1) ? $clog2(LAYERS) : 1
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_start,
    input  logic     [LAYER_W-1:0] i_layer,
    input  locator_t               i_lambda,
    input  logic                   i_fits,
    input  logic     [        3:0] i_errors,
    // one-cycle verdict
    output logic                   o_valid,
    output logic     [LAYER_W-1:0] o_layer,
    output logic                   o_correctable,
    output logic     [        3:0] o_errors
);

  localparam int STEP_W = $clog2(CHIEN_STEPS + 1);
  localparam int COUNT_W = POS_W;

  // lane p at step s tests byte k = 17 s + p, a root at alpha^(k + 52)
  locator_t terms_r;
  locator_t terms_in;
  logic [STEP_W-1:0] step_r;
  logic active_r;
  logic [CHIEN_LANES-1:0] zero_r;
  logic zero_valid_r;
  logic zero_last_r;
  logic [COUNT_W-1:0] count_r;
  logic [LAYER_W-1:0] layer_r;
  logic fits_r;
  logic [3:0] errors_r;

  logic evaluate;
  logic last_step;
  logic [CHIEN_LANES-1:0] zero;
  logic [COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0] lane_count;

  assign evaluate  = i_start || active_r;
  assign last_step = active_r && (step_r == STEP_W'(unsigned'(CHIEN_STEPS - 1)));
  assign terms_in  = i_start ? i_lambda : terms_r;

  always_comb begin
    for (int lane = 0; lane < CHIEN_LANES; lane++) begin
      gf_t sum;
      sum = terms_in[0];
      for (int power = 1; power <= RS_T; power++) begin
        sum = sum ^ gf_mul(terms_in[power], gf_alpha((RS_SHORTENED + 1 + lane) * power));
      end
      zero[lane] = sum == '0;
    end
  end

  always_ff @(posedge i_clk) begin
    // reset for the same reason as the berlekamp-massey cells
    if (!i_rst_n) begin
      terms_r <= '0;
      zero_r  <= '0;
    end else if (evaluate) begin
      terms_r[0] <= terms_in[0];
      for (int power = 1; power <= RS_T; power++) begin
        terms_r[power] <= gf_mul(terms_in[power], gf_alpha(CHIEN_LANES * power));
      end
      zero_r <= zero;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      layer_r  <= i_layer;
      fits_r   <= i_fits;
      errors_r <= i_errors;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= 1'b0;
      step_r       <= '0;
      zero_valid_r <= 1'b0;
      zero_last_r  <= 1'b0;
    end else begin
      if (evaluate || zero_valid_r) begin
        zero_valid_r <= evaluate;
        zero_last_r  <= (i_start && (CHIEN_STEPS == 1)) || last_step;
      end
      if (i_start) begin
        active_r <= CHIEN_STEPS > 1;
        step_r   <= STEP_W'(unsigned'(1));
      end else if (last_step) begin
        active_r <= 1'b0;
        step_r   <= '0;
      end else if (active_r) begin
        step_r <= step_r + STEP_W'(unsigned'(1));
      end
    end
  end

  // root count
  always_comb begin
    lane_count = '0;
    for (int lane = 0; lane < CHIEN_LANES; lane++) lane_count = lane_count + COUNT_W'(zero_r[lane]);
  end

  assign count_nxt = count_r + lane_count;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      count_r <= '0;
    end else if (zero_valid_r) begin
      count_r <= count_nxt;
    end
  end

  // a locator longer than t, or fewer distinct roots inside the codeword than its length, fails
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else if (zero_valid_r || o_valid) begin
      o_valid <= zero_valid_r && zero_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (zero_valid_r && zero_last_r) begin
      o_layer       <= layer_r;
      o_correctable <= fits_r && (count_nxt == COUNT_W'(errors_r));
      o_errors      <= errors_r;
    end
  end

`ifndef SYNTHESIS
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !active_r && !zero_valid_r);
`endif

endmodule
