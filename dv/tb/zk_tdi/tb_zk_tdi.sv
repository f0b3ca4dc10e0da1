module tb_zk_tdi;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // the small build's sizes run beside the large ones, chosen by +build=small
  string build;
  logic  run_large;
  logic  run_small;
  initial begin
    if (!$value$plusargs("build=%s", build)) build = "large";
    run_large = (build == "large");
    run_small = (build == "small");
    if (!run_large && !run_small) $fatal(1, "unknown build %s", build);
  end

  tb_zk_tdi_env #(
      .NAME("large")
  ) u_large (
      .i_clk     (clk),
      .i_selected(run_large)
  );

  tb_zk_tdi_env #(
      .NAME    ("small"),
      .SEGMENTS(1),
      .LAYERS  (1),
      .BANKS   (2)
  ) u_small (
      .i_clk     (clk),
      .i_selected(run_small)
  );

endmodule
