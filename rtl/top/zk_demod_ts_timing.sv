module zk_demod_ts_timing
  import zk_build_pkg::*;
  import zk_pkg::*;
#(
    parameter int SAMPLES_W = 14
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,

    // frame start seen on the carrier stream
    input logic      i_frame_start,
    input zk_frame_t i_frame,

    // recovered sample grid
    input logic     i_sample_strobe,
    input zk_mode_e i_mode,
    input zk_gi_e   i_gi,

    output logic                      o_frame_start,
    output zk_frame_t                 o_frame,
    output logic      [SAMPLES_W-1:0] o_symbol_samples
);

  logic                 dp_rst_n;
  logic                 pending_r;
  logic [          1:0] mode_index;
  logic [SAMPLES_W-1:0] fft_points;
  logic [SAMPLES_W-1:0] guard_samples;

  assign dp_rst_n = i_rst_n && i_dp_rst_n;

  // the frame start waits for the next recovered sample
  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      pending_r <= 1'b0;
    end else if (i_frame_start) begin
      pending_r <= 1'b1;
    end else if (i_sample_strobe) begin
      pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      o_frame <= '0;
    end else if (i_frame_start) begin
      o_frame <= i_frame;
    end
  end

  assign o_frame_start = pending_r && i_sample_strobe;

  // symbol length, mode code 3 read as mode 3
  assign mode_index = (i_mode == MODE_1) ? 2'd0 : (i_mode == MODE_2) ? 2'd1 : 2'd2;
  assign fft_points = SAMPLES_W'(1'b1) << (FFT_LOG2_MIN + int'(mode_index));
  assign guard_samples = fft_points >> (2 + int'(i_gi));
  assign o_symbol_samples = fft_points + guard_samples;

`ifndef SYNTHESIS
  a_frame_start_spacing :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) i_frame_start |-> !pending_r);
`endif

endmodule
