module zk_demap_llr
  import zk_pkg::*;
  import zk_demap_pkg::*;
(
    input logic i_clk,

    input logic     i_en,
    input zk_cell_t i_cell,
    input logic     i_erase,

    output zk_llr_t o_llr_i,
    output zk_llr_t o_llr_q
);

  localparam int MAG_W = CELL_IQ_W + 1;
  localparam logic [WEIGHTED_W-1:0] ROUND = WEIGHTED_W'(1) << (QPSK_LLR_SHIFT - 1);
  localparam int LLR_MAX = 7;

  function automatic zk_llr_t qpsk_llr(input logic signed [CELL_IQ_W-1:0] value,
                                       input logic [CELL_CSI_W-1:0] csi);
    logic [MAG_W-1:0] magnitude;
    logic [WEIGHTED_W-1:0] weighted;
    logic [WEIGHTED_W-1:0] rounded;
    logic [LLR_W-2:0] clipped;
    magnitude = value[CELL_IQ_W-1] ? unsigned'(-{value[CELL_IQ_W-1], value}) :
        MAG_W'(unsigned'(value));
    weighted = WEIGHTED_W'(magnitude) << csi;
    rounded = (weighted + ROUND) >> QPSK_LLR_SHIFT;
    clipped = (int'(rounded) > LLR_MAX) ? (LLR_W - 1)'(LLR_MAX) : rounded[LLR_W-2:0];
    return value[CELL_IQ_W-1] ? zk_llr_t'(-$signed({1'b0, clipped})) : zk_llr_t'({1'b0, clipped});
  endfunction

  // csi 0 and cells with valid low are erasures
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_erase || i_cell.csi == '0) begin
        o_llr_i <= '0;
        o_llr_q <= '0;
      end else begin
        o_llr_i <= qpsk_llr(i_cell.i, i_cell.csi);
        o_llr_q <= qpsk_llr(i_cell.q, i_cell.csi);
      end
    end
  end

`ifndef SYNTHESIS
  a_llr_range :
  assert property (@(posedge i_clk) i_en |=> ($signed(o_llr_i) != -8 && $signed(o_llr_q) != -8));
`endif

endmodule
