module zk_sync_cordic
  import zk_sync_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_start,
    input  zk_sync_sum_t               i_vector,
    output logic                       o_done,
    output logic signed  [ANGLE_W-1:0] o_angle,
    output logic                       o_busy
);

  localparam int STEP_W = 4;
  localparam logic [ANGLE_W-1:0] HALF_CIRCLE = ANGLE_W'(32768);

  logic busy_r;
  logic [STEP_W-1:0] step_r;
  logic signed [CORDIC_W-1:0] x_r;
  logic signed [CORDIC_W-1:0] y_r;
  logic [ANGLE_W-1:0] z_r;
  logic signed [CORDIC_W-1:0] x_shift;
  logic signed [CORDIC_W-1:0] y_shift;
  logic [ANGLE_W-1:0] atan_step;

  // atan(2^-i) in 2^-16 circles
  always_comb begin
    case (step_r)
      4'd0: atan_step = ANGLE_W'(8192);
      4'd1: atan_step = ANGLE_W'(4836);
      4'd2: atan_step = ANGLE_W'(2555);
      4'd3: atan_step = ANGLE_W'(1297);
      4'd4: atan_step = ANGLE_W'(651);
      4'd5: atan_step = ANGLE_W'(326);
      4'd6: atan_step = ANGLE_W'(163);
      4'd7: atan_step = ANGLE_W'(81);
      4'd8: atan_step = ANGLE_W'(41);
      4'd9: atan_step = ANGLE_W'(20);
      4'd10: atan_step = ANGLE_W'(10);
      4'd11: atan_step = ANGLE_W'(5);
      4'd12: atan_step = ANGLE_W'(3);
      default: atan_step = ANGLE_W'(1'b1);
    endcase
  end

  assign x_shift = x_r >>> step_r;
  assign y_shift = y_r >>> step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      step_r <= '0;
      o_done <= 1'b0;
    end else begin
      o_done <= 1'b0;
      if (i_start) begin
        busy_r <= 1'b1;
        step_r <= '0;
      end else if (busy_r) begin
        step_r <= step_r + STEP_W'(1'b1);
        if (step_r == STEP_W'(unsigned'(CORDIC_STEPS - 1))) begin
          busy_r <= 1'b0;
          o_done <= 1'b1;
        end
      end
    end
  end

  // vectoring toward the positive real axis
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      if (i_vector.re < 0) begin
        x_r <= -CORDIC_W'(i_vector.re);
        y_r <= -CORDIC_W'(i_vector.im);
        z_r <= HALF_CIRCLE;
      end else begin
        x_r <= CORDIC_W'(i_vector.re);
        y_r <= CORDIC_W'(i_vector.im);
        z_r <= '0;
      end
    end else if (busy_r) begin
      if (y_r >= 0) begin
        x_r <= x_r + y_shift;
        y_r <= y_r - x_shift;
        z_r <= z_r + atan_step;
      end else begin
        x_r <= x_r - y_shift;
        y_r <= y_r + x_shift;
        z_r <= z_r - atan_step;
      end
    end
  end

  assign o_angle = $signed(z_r);
  assign o_busy  = busy_r;

endmodule
