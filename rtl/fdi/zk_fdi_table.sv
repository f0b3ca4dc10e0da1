module zk_fdi_table
  import zk_pkg::*;
  import zk_fdi_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,

    // table bus
    input  zk_tbus_req_t i_tbus_req,
    output zk_tbus_rsp_t o_tbus_rsp,

    // datapath read, data one cycle later
    input  logic                          i_dp_read,
    input  logic        [RAND_ADDR_W-1:0] i_dp_addr,
    output zk_fdi_pos_t                   o_dp_position,

    // modes whose entries must not change
    input logic [2:0] i_in_use
);

  typedef enum logic [1:0] {
    T_IDLE,
    T_READ,
    T_ACK
  } table_state_e;

  table_state_e state_r;
  logic err_r;
  zk_fdi_pos_t rdata_r;

  // request decode
  logic req_mine;
  logic [1:0] req_mode;
  zk_fdi_pos_t req_position;
  logic req_index_ok;
  logic req_refused;
  logic serve;
  logic bus_access;

  assign req_mine = i_tbus_req.valid && (i_tbus_req.table_id == TABLE_CARRIER_RAND);
  assign req_mode = i_tbus_req.index[POS_W+:2];
  assign req_position = i_tbus_req.index[POS_W-1:0];

  always_comb begin
    req_index_ok = (i_tbus_req.index[TABLE_INDEX_W-1:RAND_ADDR_W] == '0) && (req_mode != 2'd3);
    if (req_index_ok) begin
      req_index_ok = (req_position < data_carriers(zk_mode_e'(req_mode)));
    end
  end

  assign req_refused = !req_index_ok || (i_tbus_req.write && i_in_use[req_mode]);

  // the datapath goes first on the RAM port
  assign serve = i_rst_n && (state_r == T_IDLE) && req_mine && !i_dp_read;
  assign bus_access = serve && !req_refused;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= T_IDLE;
    end else if (serve || state_r != T_IDLE) begin
      case (state_r)
        T_IDLE:  state_r <= (bus_access && !i_tbus_req.write) ? T_READ : T_ACK;
        T_READ:  state_r <= T_ACK;
        T_ACK:   state_r <= T_IDLE;
        default: state_r <= T_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (serve) begin
      err_r <= req_refused;
    end
  end

  logic [RAND_ADDR_W-1:0] ram_addr;
  zk_fdi_pos_t ram_rdata;

  assign ram_addr = i_dp_read ? i_dp_addr : i_tbus_req.index[RAND_ADDR_W-1:0];

  zk_spram #(
      .DEPTH(RAND_DEPTH),
      .WIDTH(POS_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_test_mode(i_test_mode),
      .i_ce   (i_dp_read || bus_access),
      .i_we   (bus_access && i_tbus_req.write),
      .i_addr (ram_addr),
      .i_wdata(i_tbus_req.wdata[POS_W-1:0]),
      .o_rdata(ram_rdata),
      .i_sleep(1'b0)
  );

  assign o_dp_position = ram_rdata;

  always_ff @(posedge i_clk) begin
    if (state_r == T_READ) begin
      rdata_r <= ram_rdata;
    end else if (serve) begin
      rdata_r <= '0;
    end
  end

  always_comb begin
    o_tbus_rsp = TBUS_RSP_IDLE;
    if (i_rst_n && state_r == T_ACK) begin
      o_tbus_rsp.ack   = 1'b1;
      o_tbus_rsp.err   = err_r;
      o_tbus_rsp.rdata = err_r ? '0 : 32'(rdata_r);
    end
  end

`ifndef SYNTHESIS
  a_ack_only_on_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == T_ACK) |-> req_mine);
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == T_READ) |=> $stable(
      i_tbus_req
  ));
  a_no_write_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (bus_access && i_tbus_req.write) |-> !i_in_use[req_mode]);
`endif

endmodule
