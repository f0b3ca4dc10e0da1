module zk_pilot_bank
  import zk_pkg::*;
  import zk_pilot_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_test_mode,
    input  logic                       i_bank,
    input  logic                       i_prev_ok,
    input  logic                       i_in_we,
    input  logic     [BANK_ADDR_W-1:0] i_in_addr,
    input  zk_cplx_t                   i_in_wdata,
    output zk_cplx_t                   o_prev_rdata,
    input  logic                       i_out_rd,
    input  logic     [BANK_ADDR_W-1:0] i_out_addr,
    output zk_cplx_t                   o_out_rdata
);

  zk_cplx_t rdata[2];

  // the input phase writes the own bank and reads the previous symbol from the other
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic own_symbol;
    logic ce;
    assign own_symbol = (i_bank == 1'(unsigned'(bank)));
    assign ce = i_rst_n && (own_symbol ? (i_in_we || i_out_rd) : (i_in_we && i_prev_ok));
    zk_spram #(
        .DEPTH(BANK_DEPTH),
        .WIDTH($bits(zk_cplx_t))
    ) u_bank (
        .i_clk  (i_clk),
        .i_test_mode(i_test_mode),
        .i_ce   (ce),
        .i_we   (own_symbol && i_in_we),
        .i_addr (i_out_rd ? i_out_addr : i_in_addr),
        .i_wdata(i_in_wdata),
        .o_rdata(rdata[bank]),
        .i_sleep(1'b0)
    );
  end

  assign o_prev_rdata = rdata[!i_bank];
  assign o_out_rdata  = rdata[i_bank];

`ifndef SYNTHESIS
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_in_we && i_out_rd));
`endif

endmodule
