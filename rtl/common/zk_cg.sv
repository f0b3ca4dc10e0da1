module zk_cg (
    input  logic i_clk,
    input  logic i_enable,
    input  logic i_test_enable,
    output logic o_clk
);

`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (i_clk),
      .ENA (i_enable),
      .SE  (i_test_enable),
      .GCLK(o_clk)
  );
`else
  logic enable_latch;

  // transparent while the clock is low, so a glitch on the enable never reaches o_clk
  always_latch begin
    if (!i_clk) begin
      enable_latch = i_enable || i_test_enable;
    end
  end

  assign o_clk = i_clk && enable_latch;
`endif

endmodule
