// The proofs define SYNTHESIS, which selects the library cell in zk_cg. This file reads the
// gate's own model (a latch open while the clock is low, and an AND) in its place.
`undef SYNTHESIS
`include "zk_cg.sv"
`define SYNTHESIS
