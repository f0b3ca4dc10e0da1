module zk_ts_slot_map
  import zk_pkg::*;
#(
    localparam int SLOT_W      = 13,
    localparam int ENTRY_W     = 2,
    localparam int WORD_W      = 32,
    localparam int ENTRIES     = WORD_W / ENTRY_W,
    localparam int ENTRY_SEL_W = $clog2(ENTRIES),
    localparam int WORDS       = 2 * (1 << SLOT_W) / ENTRIES,
    localparam int ADDR_W      = $clog2(WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,

    input  zk_tbus_req_t i_tbus_req,
    output zk_tbus_rsp_t o_tbus_rsp,

    // bank the running output reads
    input logic i_running,
    input logic i_bank_in_use,

    input  logic                   i_read,
    input  logic                   i_read_bank,
    input  logic      [SLOT_W-1:0] i_read_slot,
    output zk_layer_e              o_layer,
    output logic                   o_busy
);

  typedef enum logic [2:0] {
    T_IDLE,
    T_READ,
    T_WAIT,
    T_WRITE,
    T_ACK
  } table_state_e;

  table_state_e state_r;
  table_state_e state_nxt;
  logic [WORD_W-1:0] word_r;
  logic word_en;
  logic ack_r;
  logic ack_nxt;
  logic err_r;
  logic err_nxt;
  logic [ENTRY_W-1:0] rdata_r;
  logic [ENTRY_W-1:0] rdata_nxt;
  logic rsp_en;

  logic [ENTRY_SEL_W-1:0] read_entry_r;
  logic [WORD_W-1:0] ram_rdata;
  logic ram_ce;
  logic ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [WORD_W-1:0] ram_wdata;

  logic request;
  logic index_bad;
  logic table_bank;
  logic [ADDR_W-1:0] table_addr;
  logic [ENTRY_SEL_W-1:0] table_entry;
  logic write_refused;

  assign request = i_tbus_req.valid && (i_tbus_req.table_id == TABLE_SLOT_MAP);
  assign index_bad = (i_tbus_req.index[TABLE_INDEX_W-1:SLOT_W+1] != '0);
  assign table_bank = i_tbus_req.index[SLOT_W];
  assign table_addr = {table_bank, i_tbus_req.index[SLOT_W-1:ENTRY_SEL_W]};
  assign table_entry = i_tbus_req.index[ENTRY_SEL_W-1:0];
  assign write_refused = i_running && (table_bank == i_bank_in_use);

  // table bus, served when the output leaves the port free
  always_comb begin
    state_nxt = state_r;
    ack_nxt   = 1'b0;
    err_nxt   = 1'b0;
    rdata_nxt = rdata_r;
    word_en   = 1'b0;
    case (state_r)
      T_IDLE: begin
        if (request) begin
          if (index_bad || (i_tbus_req.write && write_refused)) begin
            ack_nxt   = 1'b1;
            err_nxt   = 1'b1;
            state_nxt = T_ACK;
          end else begin
            state_nxt = T_READ;
          end
        end
      end
      T_READ: begin
        if (!i_read) begin
          state_nxt = T_WAIT;
        end
      end
      T_WAIT: begin
        word_en = 1'b1;
        if (i_tbus_req.write) begin
          state_nxt = T_WRITE;
        end else begin
          ack_nxt   = 1'b1;
          rdata_nxt = ram_rdata[{table_entry, 1'b0}+:ENTRY_W];
          state_nxt = T_ACK;
        end
      end
      T_WRITE: begin
        // the bank may have come into use since the request was checked
        if (write_refused) begin
          ack_nxt   = 1'b1;
          err_nxt   = 1'b1;
          state_nxt = T_ACK;
        end else if (!i_read) begin
          ack_nxt   = 1'b1;
          state_nxt = T_ACK;
        end
      end
      T_ACK: begin
        state_nxt = T_IDLE;
      end
      default: begin
        state_nxt = T_IDLE;
      end
    endcase
  end

  assign rsp_en = ack_nxt || ack_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= T_IDLE;
    end else if (request || state_r != T_IDLE) begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_r   <= 1'b0;
      err_r   <= 1'b0;
      rdata_r <= '0;
    end else if (rsp_en) begin
      ack_r   <= ack_nxt;
      err_r   <= err_nxt;
      rdata_r <= rdata_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_en) begin
      word_r <= ram_rdata;
    end
  end

  always_comb begin
    o_tbus_rsp = TBUS_RSP_IDLE;
    o_tbus_rsp.ack = ack_r;
    o_tbus_rsp.err = err_r;
    o_tbus_rsp.rdata = ack_r ? 32'(rdata_r) : '0;
  end

  // merged word for a table write
  always_comb begin
    ram_wdata = word_r;
    ram_wdata[{table_entry, 1'b0}+:ENTRY_W] = i_tbus_req.wdata[ENTRY_W-1:0];
  end

  // the output reads first
  always_comb begin
    ram_ce   = 1'b0;
    ram_we   = 1'b0;
    ram_addr = table_addr;
    if (!i_rst_n) begin
      ram_ce = 1'b0;
    end else if (i_read) begin
      ram_ce   = 1'b1;
      ram_addr = {i_read_bank, i_read_slot[SLOT_W-1:ENTRY_SEL_W]};
    end else if (state_r == T_READ) begin
      ram_ce = 1'b1;
    end else if (state_r == T_WRITE && !write_refused) begin
      ram_ce = 1'b1;
      ram_we = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read) begin
      read_entry_r <= i_read_slot[ENTRY_SEL_W-1:0];
    end
  end

  assign o_layer = zk_layer_e'(ram_rdata[{read_entry_r, 1'b0}+:ENTRY_W]);
  assign o_busy  = request || (state_r != T_IDLE) || ack_r;

  zk_spram #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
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

`ifndef SYNTHESIS
  a_ack_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_r |=> !ack_r);
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r != T_IDLE && state_r != T_ACK) |-> request);
  a_no_write_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ram_we && i_running) |-> (ram_addr[ADDR_W-1] != i_bank_in_use));
`endif

endmodule
