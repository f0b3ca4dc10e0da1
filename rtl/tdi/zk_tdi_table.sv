module zk_tdi_table
  import zk_pkg::*;
  import zk_tdi_pkg::*;
#(
    parameter  int STRIDE         = TABLE_STRIDE,
    parameter  int CARRIERS_MODE1 = SEG_DATA_CARRIERS_MODE1,
    localparam int J_W            = $clog2(STRIDE),
    localparam int DEPTH          = TABLE_MODES * STRIDE,
    localparam int ADDR_W         = $clog2(DEPTH),
    localparam int KSUM_W         = $clog2(4 * CARRIERS_MODE1 * ((1 << FACTOR_W) - 1) + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,

    // table bus
    input  zk_tbus_req_t i_tbus_req,
    output zk_tbus_rsp_t o_tbus_rsp,

    // datapath read, data in the next cycle
    input  logic                    i_dp_read,
    input  zk_mode_e                i_dp_mode,
    input  logic     [     J_W-1:0] i_dp_carrier,
    output logic     [FACTOR_W-1:0] o_dp_factor,

    // mode in use by the datapath, and config loads in progress
    input logic     i_in_use,
    input zk_mode_e i_use_mode,
    input logic     i_hold,

    output logic [KSUM_W-1:0] o_factor_sum[TABLE_MODES],
    output logic              o_ready,
    output logic              o_access
);

  typedef enum logic [2:0] {
    T_CLEAR,
    T_IDLE,
    T_READ,
    T_DATA,
    T_WRITE,
    T_ACK
  } table_state_e;

  table_state_e state_r, state_nxt;

  logic [ADDR_W-1:0] clear_addr_r;
  logic [ADDR_W-1:0] bus_addr_r;
  logic [1:0] bus_mode_r;
  logic [FACTOR_W-1:0] bus_wdata_r;
  logic bus_write_r;
  logic [FACTOR_W-1:0] old_factor_r;
  logic err_r;
  logic [KSUM_W-1:0] factor_sum_r[TABLE_MODES];

  logic ram_ce;
  logic ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [FACTOR_W-1:0] ram_wdata;
  logic [FACTOR_W-1:0] ram_rdata;

  // request decode
  logic req_mine;
  logic [1:0] req_mode;
  logic [J_W-1:0] req_carrier;
  logic req_index_ok;
  logic req_refused;
  logic write_in_use;
  logic port_free;

  assign req_mine = i_tbus_req.valid && (i_tbus_req.table_id == TABLE_TDI_DELAY);
  assign req_mode = i_tbus_req.index[J_W+:2];
  assign req_carrier = i_tbus_req.index[J_W-1:0];

  always_comb begin
    req_index_ok = (i_tbus_req.index >> (J_W + 2)) == '0;
    case (req_mode)
      2'd0: req_index_ok = req_index_ok && (int'(req_carrier) < CARRIERS_MODE1);
      2'd1: req_index_ok = req_index_ok && (int'(req_carrier) < 2 * CARRIERS_MODE1);
      2'd2: req_index_ok = req_index_ok && (int'(req_carrier) < 4 * CARRIERS_MODE1);
      default: req_index_ok = 1'b0;
    endcase
  end

  assign req_refused = !req_index_ok || (i_tbus_req.write && i_in_use && (req_mode == 2'(i_use_mode)));
  assign write_in_use = i_in_use && (bus_mode_r == 2'(i_use_mode));
  assign port_free = !i_dp_read;

  // state
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      T_CLEAR: if (int'(clear_addr_r) == DEPTH - 1) state_nxt = T_IDLE;
      T_IDLE:  if (req_mine) state_nxt = req_refused ? T_ACK : T_READ;
      T_READ:  if (port_free) state_nxt = T_DATA;
      T_DATA:  state_nxt = bus_write_r ? T_WRITE : T_ACK;
      T_WRITE: if (port_free && !i_hold) state_nxt = T_ACK;
      T_ACK:   state_nxt = T_IDLE;
      default: state_nxt = T_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= T_CLEAR;
    end else if (state_nxt != state_r) begin
      state_r <= state_nxt;
    end
  end

  // clear walk after reset, so the factor sums match the RAM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_addr_r <= '0;
    end else if (state_r == T_CLEAR) begin
      clear_addr_r <= clear_addr_r + 1'b1;
    end
  end

  // request fields
  always_ff @(posedge i_clk) begin
    if (state_r == T_IDLE && req_mine) begin
      bus_addr_r  <= ADDR_W'(i_tbus_req.index);
      bus_mode_r  <= req_mode;
      bus_wdata_r <= i_tbus_req.wdata[FACTOR_W-1:0];
      bus_write_r <= i_tbus_req.write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= 1'b0;
    end else if (state_r == T_IDLE && req_mine) begin
      err_r <= req_refused;
    end else if (state_r == T_WRITE && port_free && !i_hold) begin
      err_r <= write_in_use;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == T_DATA) begin
      old_factor_r <= ram_rdata;
    end
  end

  // factor sums per mode
  for (genvar mode = 0; mode < TABLE_MODES; mode++) begin : g_sum
    logic sum_update;
    assign sum_update = (state_r == T_WRITE) && port_free && !i_hold && !write_in_use &&
        (int'(bus_mode_r) == mode);
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        factor_sum_r[mode] <= '0;
      end else if (sum_update) begin
        factor_sum_r[mode] <= factor_sum_r[mode] - KSUM_W'(old_factor_r) + KSUM_W'(bus_wdata_r);
      end
    end
  end

  // one port, datapath first
  always_comb begin
    ram_ce = 1'b0;
    ram_we = 1'b0;
    ram_addr = bus_addr_r;
    ram_wdata = bus_wdata_r;
    if (state_r == T_CLEAR) begin
      ram_ce = 1'b1;
      ram_we = 1'b1;
      ram_addr = clear_addr_r;
      ram_wdata = '0;
    end else if (i_dp_read) begin
      ram_ce   = 1'b1;
      ram_addr = {i_dp_mode, i_dp_carrier};
    end else if (state_r == T_READ) begin
      ram_ce = 1'b1;
    end else if (state_r == T_WRITE && !i_hold && !write_in_use) begin
      ram_ce = 1'b1;
      ram_we = 1'b1;
    end
    if (!i_rst_n) begin
      ram_ce = 1'b0;
    end
  end

  zk_spram #(
      .DEPTH(DEPTH),
      .WIDTH(FACTOR_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_test_mode(i_test_mode),
      .i_ce   (ram_ce),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata),
      .i_sleep(1'b0)
  );

  assign o_dp_factor = ram_rdata;
  assign o_factor_sum = factor_sum_r;
  assign o_ready = (state_r != T_CLEAR);
  assign o_access = ram_ce;

  always_comb begin
    o_tbus_rsp = TBUS_RSP_IDLE;
    if (state_r == T_ACK) begin
      o_tbus_rsp.ack   = 1'b1;
      o_tbus_rsp.err   = err_r;
      o_tbus_rsp.rdata = 32'(old_factor_r);
    end
  end

`ifndef SYNTHESIS
  // the datapath never reads during the clear walk
  a_no_read_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == T_CLEAR) |-> !i_dp_read);
  // the request holds until the ack
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r inside {T_READ, T_DATA, T_WRITE}) |-> req_mine);
  a_datapath_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dp_read |-> (int'(i_dp_carrier) < (CARRIERS_MODE1 << int'(i_dp_mode))));
`endif

endmodule
