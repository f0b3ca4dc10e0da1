module zk_pilot_estimate
  import zk_pilot_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  logic                      i_decide,
    input  logic                      i_apply,
    input  logic                      i_theta_clear,
    input  logic                      i_measure,
    input  logic                      i_offset_lock,
    input  logic        [        3:0] i_fft_bits,
    input  logic        [        3:0] i_sfo_shift,
    input  logic signed [  ACC_W-1:0] i_low_re,
    input  logic signed [  ACC_W-1:0] i_low_im,
    input  logic signed [  ACC_W-1:0] i_high_re,
    input  logic signed [  ACC_W-1:0] i_high_im,
    output logic                      o_angles_done,
    output logic        [ANGLE_W-1:0] o_theta,
    output logic                      o_cfo_valid,
    output logic signed [       15:0] o_cfo,
    output logic                      o_sfo_valid,
    output logic signed [       23:0] o_sfo
);

  logic [1:0] cordic_run_r;
  logic cordic_pending_r;
  logic cordic_start_r;
  logic cordic_done;
  logic [ANGLE_W-1:0] cordic_angle;
  logic signed [ACC_W-1:0] cordic_re;
  logic signed [ACC_W-1:0] cordic_im;
  logic [ANGLE_W-1:0] angle_low_r;
  logic [ANGLE_W-1:0] angle_high_r;
  logic [ANGLE_W-1:0] angle_all_r;
  logic angles_done_r;
  logic [ANGLE_W-1:0] theta_r;

  // angles of the low half, the high half and both
  always_comb begin
    case (cordic_run_r)
      2'd0: begin
        cordic_re = i_low_re;
        cordic_im = i_low_im;
      end
      2'd1: begin
        cordic_re = i_high_re;
        cordic_im = i_high_im;
      end
      default: begin
        cordic_re = i_low_re + i_high_re;
        cordic_im = i_low_im + i_high_im;
      end
    endcase
  end

  // each run starts a clock after its selection is set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cordic_run_r <= '0;
      angles_done_r <= 1'b0;
      cordic_pending_r <= 1'b0;
      cordic_start_r <= 1'b0;
    end else begin
      cordic_start_r <= i_start || (cordic_done && cordic_pending_r && cordic_run_r != 2'd2);
      if (i_start) begin
        cordic_run_r <= '0;
        angles_done_r <= 1'b0;
        cordic_pending_r <= 1'b1;
      end else if (cordic_done && cordic_pending_r) begin
        if (cordic_run_r == 2'd2) begin
          angles_done_r <= 1'b1;
          cordic_pending_r <= 1'b0;
        end else begin
          cordic_run_r <= cordic_run_r + 2'd1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cordic_done) begin
      case (cordic_run_r)
        2'd0: angle_low_r <= cordic_angle;
        2'd1: angle_high_r <= cordic_angle;
        default: angle_all_r <= cordic_angle;
      endcase
    end
  end

  zk_pilot_cordic u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(cordic_start_r),
      .i_re   (cordic_re),
      .i_im   (cordic_im),
      .o_done (cordic_done),
      .o_angle(cordic_angle)
  );

  assign o_angles_done = angles_done_r;

  // CFO and SFO
  logic signed [ ANGLE_W-1:0] drift;
  logic signed [ ANGLE_W-1:0] slope;
  logic signed [ ANGLE_W+9:0] cfo_wide;
  logic signed [ANGLE_W+10:0] sfo_wide;
  assign drift = $signed(angle_all_r);
  assign slope = $signed(angle_high_r - angle_low_r);
  assign cfo_wide = ((ANGLE_W + 10)'(drift) <<< 8) + ((ANGLE_W + 10)'(1) <<< (i_fft_bits - 4'd1));
  assign sfo_wide = -((ANGLE_W + 11)'(slope) <<< i_sfo_shift);

  function automatic logic signed [23:0] sat24(input logic signed [ANGLE_W+10:0] value);
    logic signed [23:0] result;
    if (value > 27'sd8388607) begin
      result = 24'sd8388607;
    end else if (value < -27'sd8388608) begin
      result = -24'sd8388608;
    end else begin
      result = 24'(value);
    end
    return result;
  endfunction

  // The reports are formed in the decision clocks once the angles are known, so
  // the clock that applies the decisions only selects them.
  logic signed [15:0] cfo_now;
  logic signed [23:0] sfo_now;
  logic signed [15:0] cfo_value_r;
  logic signed [23:0] sfo_value_r;
  assign cfo_now = 16'(cfo_wide >>> i_fft_bits);
  assign sfo_now = sat24(sfo_wide);

  always_ff @(posedge i_clk) begin
    if (i_decide && angles_done_r) begin
      cfo_value_r <= cfo_now;
      sfo_value_r <= sfo_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      theta_r <= '0;
      o_cfo_valid <= 1'b0;
      o_sfo_valid <= 1'b0;
    end else begin
      o_cfo_valid <= 1'b0;
      o_sfo_valid <= 1'b0;
      if (i_apply) begin
        if (i_theta_clear) begin
          theta_r <= '0;
        end else if (i_measure) begin
          theta_r <= theta_r + angle_all_r;
        end
        if (i_measure && i_offset_lock) begin
          o_cfo_valid <= 1'b1;
          o_cfo <= cfo_value_r;
          o_sfo_valid <= 1'b1;
          o_sfo <= sfo_value_r;
        end
      end
    end
  end

  assign o_theta = theta_r;

`ifndef SYNTHESIS
  a_angles_before_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apply |-> angles_done_r);
  a_reports_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apply |-> (cfo_value_r == cfo_now) && (sfo_value_r == sfo_now));
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !cordic_pending_r);
`endif

endmodule
