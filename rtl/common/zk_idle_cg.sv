module zk_idle_cg #(
    parameter int HOLD = 0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_dp_rst_n,
    input  logic i_test_mode,
    input  logic i_activity,
    output logic o_clk
);

  logic dp_rst_n_r;
  logic wake;
  logic enable;

  // an edge of the datapath reset wakes the group for one clock, so its
  // synchronous resets take effect and a group held in reset then stops
  assign wake = i_activity || (i_dp_rst_n != dp_rst_n_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dp_rst_n_r <= 1'b0;
    end else begin
      dp_rst_n_r <= i_dp_rst_n;
    end
  end

  // registers written one or more clocks after the last activity
  if (HOLD > 0) begin : g_hold
    localparam int HOLD_W = $clog2(HOLD + 1);

    logic [HOLD_W-1:0] hold_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        hold_r <= '0;
      end else if (wake) begin
        hold_r <= HOLD_W'(HOLD);
      end else if (hold_r != '0) begin
        hold_r <= hold_r - 1'b1;
      end
    end

    assign enable = wake || (hold_r != '0);
  end else begin : g_exact
    assign enable = wake;
  end

  zk_cg u_cg (
      .i_clk        (i_clk),
      .i_enable     (!i_rst_n || enable),
      .i_test_enable(i_test_mode),
      .o_clk        (o_clk)
  );

endmodule
