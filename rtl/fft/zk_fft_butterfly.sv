module zk_fft_butterfly
  import zk_fft_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_radix2,
    input  logic         [  FFT_SHIFT_W-1:0] i_shift,
    input  logic                             i_valid,
    input  logic         [              1:0] i_k,
    input  zk_fft_word_t                     i_data,
    input  logic signed  [FFT_TWIDDLE_W-1:0] i_twiddle_re,
    input  logic signed  [FFT_TWIDDLE_W-1:0] i_twiddle_im,
    output logic                             o_twiddle_en,
    output logic                             o_busy,
    output logic                             o_valid,
    output zk_fft_word_t                     o_data
);

  localparam int X_W = 16;
  localparam int PAIR_W = X_W + 1;
  localparam int Y_W = X_W + 2;
  localparam int PRODUCT_W = Y_W + FFT_TWIDDLE_W;
  localparam int SUM_W = PRODUCT_W + 1;
  // select and add, multiply, combine, round, shift, saturate
  localparam int STAGES = 10;
  localparam int SELECT_STAGE = 4;
  localparam int MULTIPLY_STAGE = 5;
  localparam int COMBINE_STAGE = 6;
  localparam int ROUND_STAGE = 7;
  localparam int SHIFT_STAGE = 8;
  localparam int SATURATE_STAGE = 9;

  logic [STAGES:1] valid_r;
  logic [1:0] k_r[1:SELECT_STAGE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_valid || (valid_r != '0)) begin
      valid_r <= {valid_r[STAGES-1:1], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid || (valid_r[SELECT_STAGE-1:1] != '0)) begin
      k_r[1] <= i_k;
      for (int stage = 2; stage <= SELECT_STAGE; stage++) begin
        k_r[stage] <= k_r[stage-1];
      end
    end
  end

  // input gather
  zk_fft_word_t gather_r[3];
  logic gather_done;

  assign gather_done = i_valid && (i_k == 2'd3);

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      gather_r[0] <= gather_r[1];
      gather_r[1] <= gather_r[2];
      gather_r[2] <= i_data;
    end
  end

  // pair sums and differences
  zk_fft_word_t x0, x1, x2, x3;
  zk_fft_word_t sum_left, sum_right, diff_left, diff_right;
  logic signed [PAIR_W-1:0] a_re_r, a_im_r, b_re_r, b_im_r;
  logic signed [PAIR_W-1:0] c_re_r, c_im_r, d_re_r, d_im_r;

  assign x0 = gather_r[0];
  assign x1 = gather_r[1];
  assign x2 = gather_r[2];
  assign x3 = i_data;

  always_comb begin
    if (i_radix2) begin
      sum_left   = x0;
      sum_right  = x1;
      diff_left  = x2;
      diff_right = x3;
    end else begin
      sum_left   = x0;
      sum_right  = x2;
      diff_left  = x1;
      diff_right = x3;
    end
  end

  always_ff @(posedge i_clk) begin
    if (gather_done) begin
      a_re_r <= PAIR_W'(sum_left.re) + PAIR_W'(sum_right.re);
      a_im_r <= PAIR_W'(sum_left.im) + PAIR_W'(sum_right.im);
      b_re_r <= PAIR_W'(sum_left.re) - PAIR_W'(sum_right.re);
      b_im_r <= PAIR_W'(sum_left.im) - PAIR_W'(sum_right.im);
      c_re_r <= PAIR_W'(diff_left.re) + PAIR_W'(diff_right.re);
      c_im_r <= PAIR_W'(diff_left.im) + PAIR_W'(diff_right.im);
      d_re_r <= PAIR_W'(diff_left.re) - PAIR_W'(diff_right.re);
      d_im_r <= PAIR_W'(diff_left.im) - PAIR_W'(diff_right.im);
    end
  end

  // output select
  logic signed [Y_W-1:0] y_re_nxt, y_im_nxt, y_re_r, y_im_r;

  always_comb begin
    if (i_radix2) begin
      case (k_r[SELECT_STAGE])
        2'd0: begin
          y_re_nxt = Y_W'(a_re_r);
          y_im_nxt = Y_W'(a_im_r);
        end
        2'd1: begin
          y_re_nxt = Y_W'(b_re_r);
          y_im_nxt = Y_W'(b_im_r);
        end
        2'd2: begin
          y_re_nxt = Y_W'(c_re_r);
          y_im_nxt = Y_W'(c_im_r);
        end
        default: begin
          y_re_nxt = Y_W'(d_re_r);
          y_im_nxt = Y_W'(d_im_r);
        end
      endcase
    end else begin
      case (k_r[SELECT_STAGE])
        2'd0: begin
          y_re_nxt = Y_W'(a_re_r) + Y_W'(c_re_r);
          y_im_nxt = Y_W'(a_im_r) + Y_W'(c_im_r);
        end
        2'd1: begin
          y_re_nxt = Y_W'(b_re_r) + Y_W'(d_im_r);
          y_im_nxt = Y_W'(b_im_r) - Y_W'(d_re_r);
        end
        2'd2: begin
          y_re_nxt = Y_W'(a_re_r) - Y_W'(c_re_r);
          y_im_nxt = Y_W'(a_im_r) - Y_W'(c_im_r);
        end
        default: begin
          y_re_nxt = Y_W'(b_re_r) - Y_W'(d_im_r);
          y_im_nxt = Y_W'(b_im_r) + Y_W'(d_re_r);
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[SELECT_STAGE]) begin
      y_re_r <= y_re_nxt;
      y_im_r <= y_im_nxt;
    end
  end

  // twiddle multiply
  logic signed [PRODUCT_W-1:0] rr_r, ii_r, ri_r, ir_r;
  logic signed [SUM_W-1:0] p_re_r, p_im_r;

  assign o_twiddle_en = valid_r[SELECT_STAGE-3] || valid_r[SELECT_STAGE-2]
      || valid_r[SELECT_STAGE-1] || valid_r[SELECT_STAGE];

  always_ff @(posedge i_clk) begin
    if (valid_r[MULTIPLY_STAGE]) begin
      rr_r <= PRODUCT_W'(y_re_r) * PRODUCT_W'(i_twiddle_re);
      ii_r <= PRODUCT_W'(y_im_r) * PRODUCT_W'(i_twiddle_im);
      ri_r <= PRODUCT_W'(y_re_r) * PRODUCT_W'(i_twiddle_im);
      ir_r <= PRODUCT_W'(y_im_r) * PRODUCT_W'(i_twiddle_re);
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[COMBINE_STAGE]) begin
      p_re_r <= SUM_W'(rr_r) - SUM_W'(ii_r);
      p_im_r <= SUM_W'(ri_r) + SUM_W'(ir_r);
    end
  end

  // round half up, shift, saturate
  logic [SUM_W-1:0] half;
  logic signed [SUM_W-1:0] round_re_r, round_im_r;
  logic signed [SUM_W-1:0] shift_re_r, shift_im_r;
  zk_fft_word_t out_r;

  assign half = (i_shift == '0) ? '0 : ({{(SUM_W - 1) {1'b0}}, 1'b1} << (i_shift - 1'b1));

  always_ff @(posedge i_clk) begin
    if (valid_r[ROUND_STAGE]) begin
      round_re_r <= p_re_r + $signed(half);
      round_im_r <= p_im_r + $signed(half);
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[SHIFT_STAGE]) begin
      shift_re_r <= round_re_r >>> i_shift;
      shift_im_r <= round_im_r >>> i_shift;
    end
  end

  function automatic logic signed [X_W-1:0] saturate(input logic signed [SUM_W-1:0] value);
    logic signed [X_W-1:0] result;
    if (value > SUM_W'(32767)) begin
      result = X_W'(32767);
    end else if (value < -SUM_W'(32768)) begin
      result = X_W'(-32768);
    end else begin
      result = X_W'(value);
    end
    return result;
  endfunction

  always_ff @(posedge i_clk) begin
    if (valid_r[SATURATE_STAGE]) begin
      out_r.re <= saturate(shift_re_r);
      out_r.im <= saturate(shift_im_r);
    end
  end

  assign o_valid = valid_r[STAGES];
  assign o_data  = out_r;
  assign o_busy  = i_valid || (valid_r != '0);

`ifndef SYNTHESIS
  // four points per butterfly, in order
  logic [1:0] expect_k_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_k_r <= '0;
    end else if (i_valid) begin
      expect_k_r <= expect_k_r + 2'd1;
    end
  end
  a_k_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_k == expect_k_r));
  a_group_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid && (i_k != 2'd3)) |=> i_valid);
`endif

endmodule
