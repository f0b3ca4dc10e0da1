// the slot-map RAM is cut from the input proof, so only its ports are needed
(* blackbox *)
module fakeram7_2048x39 (
    input  logic          clk,
    input  logic          ce_in,
    input  logic          we_in,
    input  logic [11-1:0] addr_in,
    input  logic [39-1:0] wd_in,
    output logic [39-1:0] rd_out
);
endmodule
