module zk_idle_cg (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_dp_rst_n,
    input  logic i_test_mode,
    input  logic i_activity,
    output logic o_clk
);

  logic dp_rst_n_r;
  logic enable;

  // an edge of the datapath reset opens the gate for one clock, so its
  // synchronous resets take effect and a group held in reset then stops
  assign enable = i_activity || (i_dp_rst_n != dp_rst_n_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dp_rst_n_r <= 1'b0;
    end else begin
      dp_rst_n_r <= i_dp_rst_n;
    end
  end

  zk_cg u_cg (
      .i_clk        (i_clk),
      .i_enable     (!i_rst_n || enable),
      .i_test_enable(i_test_mode),
      .o_clk        (o_clk)
  );

endmodule
