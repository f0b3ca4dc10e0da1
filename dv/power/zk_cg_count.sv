// bound into every zk_cg by the benches that count enabled flop-cycles
module zk_cg_count (
    input logic i_clk
);

  longint count = 0;

  always @(posedge i_clk) count++;

endmodule
