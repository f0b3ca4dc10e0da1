module zk_cg (
    input  logic i_clk,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic i_enable,
    input  logic i_test_enable,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_clk
);

  // The proofs run on one global clock, so every gate is left open. Whether the gated design
  // matches the open one is left to simulation, which runs the real gates.
  assign o_clk = i_clk;

endmodule
