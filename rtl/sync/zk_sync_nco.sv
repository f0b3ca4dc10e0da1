module zk_sync_nco
  import zk_pkg::*;
  import zk_fft_pkg::*;
  import zk_sync_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  zk_sample_t               i_sample,
    input  logic signed [FREQ_W-1:0] i_freq,
    output logic                     o_valid,
    output zk_sample_t               o_sample,
    output logic                     o_busy
);

  localparam int STEP_W = 3;
  // twiddle lookup takes three enabled clocks, then multiply, then sum
  localparam logic [STEP_W-1:0] STEP_LAST_LOOKUP = STEP_W'(3);
  localparam logic [STEP_W-1:0] STEP_MULTIPLY = STEP_W'(4);
  localparam logic [STEP_W-1:0] STEP_SUM = STEP_W'(5);
  localparam int ROUND_SHIFT = FFT_TWIDDLE_W - 2;
  localparam int PRODUCT_W = SAMPLE_W + FFT_TWIDDLE_W;
  localparam int WIDE_W = PRODUCT_W + 1;
  localparam logic signed [WIDE_W-1:0] SAMPLE_MAX = WIDE_W'(2047);
  localparam logic signed [WIDE_W-1:0] SAMPLE_MIN = -WIDE_W'(2048);

  logic [PHASE_W-1:0] phase_r;
  logic [FFT_CIRCLE_W-1:0] angle_r;
  zk_sample_t sample_r;
  logic [STEP_W-1:0] step_r;
  logic busy_r;
  logic lookup_en;
  logic signed [FFT_TWIDDLE_W-1:0] w_re;
  logic signed [FFT_TWIDDLE_W-1:0] w_im;
  logic signed [PRODUCT_W-1:0] prod_ir_r;
  logic signed [PRODUCT_W-1:0] prod_qi_r;
  logic signed [PRODUCT_W-1:0] prod_ii_r;
  logic signed [PRODUCT_W-1:0] prod_qr_r;
  logic signed [WIDE_W-1:0] sum_re;
  logic signed [WIDE_W-1:0] sum_im;
  logic signed [WIDE_W-1:0] rounded_re;
  logic signed [WIDE_W-1:0] rounded_im;
  // the bits below the table index only carry the rounding
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PHASE_W-1:0] phase_rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FFT_CIRCLE_W-1:0] angle;

  // phase accumulator
  assign phase_rounded = phase_r + PHASE_W'(32'd1024);
  assign angle = phase_rounded[PHASE_W-1-:FFT_CIRCLE_W];
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
      busy_r  <= 1'b0;
      step_r  <= '0;
    end else if (i_valid) begin
      phase_r <= phase_r + $unsigned(i_freq);
      busy_r  <= 1'b1;
      step_r  <= '0;
    end else if (busy_r) begin
      step_r <= step_r + STEP_W'(1'b1);
      if (step_r == STEP_SUM) begin
        busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      angle_r  <= angle;
      sample_r <= i_sample;
    end
  end

  // twiddle of zk_fft
  assign lookup_en = busy_r && (step_r < STEP_LAST_LOOKUP);
  zk_fft_twiddle u_twiddle (
      .i_clk  (i_clk),
      .i_en   (lookup_en),
      .i_angle(angle_r),
      .o_re   (w_re),
      .o_im   (w_im)
  );

  // complex multiply
  always_ff @(posedge i_clk) begin
    if (busy_r && step_r == STEP_MULTIPLY - STEP_W'(1'b1)) begin
      prod_ir_r <= PRODUCT_W'(sample_r.i) * PRODUCT_W'(w_re);
      prod_qi_r <= PRODUCT_W'(sample_r.q) * PRODUCT_W'(w_im);
      prod_ii_r <= PRODUCT_W'(sample_r.i) * PRODUCT_W'(w_im);
      prod_qr_r <= PRODUCT_W'(sample_r.q) * PRODUCT_W'(w_re);
    end
  end

  assign sum_re = WIDE_W'(prod_ir_r) - WIDE_W'(prod_qi_r) + WIDE_W'(1 << (ROUND_SHIFT - 1));
  assign sum_im = WIDE_W'(prod_ii_r) + WIDE_W'(prod_qr_r) + WIDE_W'(1 << (ROUND_SHIFT - 1));
  assign rounded_re = sum_re >>> ROUND_SHIFT;
  assign rounded_im = sum_im >>> ROUND_SHIFT;

  // round and saturate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= busy_r && (step_r == STEP_SUM - STEP_W'(1'b1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (busy_r && step_r == STEP_SUM - STEP_W'(1'b1)) begin
      o_sample.i <= (rounded_re > SAMPLE_MAX) ? SAMPLE_W'(SAMPLE_MAX) :
          (rounded_re < SAMPLE_MIN) ? SAMPLE_W'(SAMPLE_MIN) : SAMPLE_W'(rounded_re);
      o_sample.q <= (rounded_im > SAMPLE_MAX) ? SAMPLE_W'(SAMPLE_MAX) :
          (rounded_im < SAMPLE_MIN) ? SAMPLE_W'(SAMPLE_MIN) : SAMPLE_W'(rounded_im);
    end
  end

  assign o_busy = busy_r;

`ifndef SYNTHESIS
  // strobes closer than one lookup would overwrite the sample in flight
  a_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !busy_r);
`endif

endmodule
