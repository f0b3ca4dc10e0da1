module zk_idle_cg #(
    parameter  int HOLD   = 1024,
    localparam int HOLD_W = $clog2(HOLD + 1)
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_dp_rst_n,
    input  logic i_activity,
    output logic o_clk
);

  logic [HOLD_W-1:0] hold_r;
  logic              dp_rst_n_r;
  logic              wake;

  // an edge of the datapath reset wakes the unit, so synchronous resets take effect
  // and a unit held in reset stops once HOLD clocks have passed
  assign wake = i_activity || (i_dp_rst_n != dp_rst_n_r);

  // the clock runs HOLD cycles past the last activity, so that work already
  // inside the unit drains before its flops stop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r     <= HOLD_W'(HOLD);
      dp_rst_n_r <= 1'b0;
    end else begin
      dp_rst_n_r <= i_dp_rst_n;
      if (wake) begin
        hold_r <= HOLD_W'(HOLD);
      end else if (hold_r != '0) begin
        hold_r <= hold_r - 1'b1;
      end
    end
  end

  zk_cg u_cg (
      .i_clk        (i_clk),
      .i_enable     (!i_rst_n || wake || hold_r != '0),
      .i_test_enable(1'b0),
      .o_clk        (o_clk)
  );

endmodule
