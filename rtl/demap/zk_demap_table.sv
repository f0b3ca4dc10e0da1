module zk_demap_table
  import zk_pkg::*;
  import zk_demap_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  zk_tbus_req_t i_tbus_req,
    output zk_tbus_rsp_t o_tbus_rsp,

    input logic i_qam64_in_use,
    input logic i_dqpsk_in_use,
    input logic i_qam64_pending,
    input logic i_dqpsk_pending,

    output zk_line_layout_t                     o_qam64_layout,
    output logic                                o_qam64_fits,
    output zk_quadrant_t    [DQPSK_ENTRIES-1:0] o_dqpsk_quadrant
);

  localparam int TOTAL_W = LINE_ADDR_W + 1;
  localparam logic [LINE_PTR_W-1:0] LINE_LENGTH = LINE_PTR_W'(LINE_FULL);

  logic [QAM64_DELAY_W-1:0] qam64_r[QAM64_BRANCHES];
  logic [DQPSK_STEP_W-1:0] dqpsk_r[DQPSK_ENTRIES];
  zk_line_layout_t layout_r;
  logic fits_r;

  logic ack_r;
  logic err_r;
  logic [31:0] rdata_r;

  logic is_qam64;
  logic is_dqpsk;
  logic pending;
  logic serve;
  logic index_ok;
  logic value_ok;
  logic in_use;
  logic refused;
  logic [31:0] entry;
  logic qam64_write;
  logic dqpsk_write;

  assign is_qam64 = (i_tbus_req.table_id == TABLE_QAM64_DELAY);
  assign is_dqpsk = (i_tbus_req.table_id == TABLE_DQPSK_MAP);

  // a write waits until no cell ahead of its table use can still decide a start
  assign pending = i_tbus_req.write && (is_qam64 ? i_qam64_pending : i_dqpsk_pending);
  assign serve = i_tbus_req.valid && (is_qam64 || is_dqpsk) && !ack_r && !pending;

  // request checks
  always_comb begin
    entry = '0;
    if (is_qam64) begin
      index_ok = (int'(i_tbus_req.index) < QAM64_BRANCHES);
      value_ok = (int'(i_tbus_req.wdata[QAM64_DELAY_W-1:0]) <= LINE_FULL);
      in_use   = i_qam64_in_use;
      if (index_ok) begin
        entry[QAM64_DELAY_W-1:0] = qam64_r[i_tbus_req.index[2:0]];
      end
    end else begin
      index_ok = (int'(i_tbus_req.index) < DQPSK_ENTRIES);
      value_ok = i_tbus_req.wdata[0];
      in_use   = i_dqpsk_in_use;
      if (index_ok) begin
        entry[DQPSK_STEP_W-1:0] = dqpsk_r[i_tbus_req.index[1:0]];
      end
    end
  end

  assign refused = !index_ok || (i_tbus_req.write && (!value_ok || in_use));
  assign qam64_write = serve && is_qam64 && i_tbus_req.write && !refused;
  assign dqpsk_write = serve && is_dqpsk && i_tbus_req.write && !refused;

  // tables
  for (genvar branch = 0; branch < QAM64_BRANCHES; branch++) begin : g_qam64
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        qam64_r[branch] <= '0;
      end else if (qam64_write && int'(i_tbus_req.index) == branch) begin
        qam64_r[branch] <= i_tbus_req.wdata[QAM64_DELAY_W-1:0];
      end
    end
  end

  for (genvar index = 0; index < DQPSK_ENTRIES; index++) begin : g_dqpsk
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        dqpsk_r[index] <= '0;
      end else if (dqpsk_write && int'(i_tbus_req.index) == index) begin
        dqpsk_r[index] <= i_tbus_req.wdata[DQPSK_STEP_W-1:0];
      end
    end
    assign o_dqpsk_quadrant[index] = dqpsk_r[index][DQPSK_STEP_W-1:1];
  end

  // 64qam line layout, updated by the difference of the written entry so that a write
  // costs one add per branch instead of a chain of six
  typedef logic signed [QAM64_DELAY_W:0] change_t;

  logic [TOTAL_W-1:0] total_r;
  logic [QAM64_DELAY_W-1:0] written_old;
  logic [QAM64_DELAY_W-1:0] written_new;
  change_t change;
  logic [TOTAL_W-1:0] total_nxt;
  zk_line_layout_t layout_nxt;

  assign written_old = entry[QAM64_DELAY_W-1:0];
  assign written_new = i_tbus_req.wdata[QAM64_DELAY_W-1:0];
  assign change = change_t'(written_old) - change_t'(written_new);
  assign total_nxt = total_r + unsigned'(TOTAL_W'(change));

  always_comb begin
    layout_nxt = layout_r;
    for (int branch = 0; branch < QAM64_BRANCHES; branch++) begin
      if (int'(i_tbus_req.index) == branch) begin
        layout_nxt[branch].length = LINE_LENGTH - written_new;
      end else if (int'(i_tbus_req.index) < branch) begin
        layout_nxt[branch].base = layout_r[branch].base + unsigned'(LINE_ADDR_W'(change));
      end
    end
  end

  // a cleared table has every delay 0 and lines of 720 entries, so 64qam cannot start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int branch = 0; branch < QAM64_BRANCHES; branch++) begin
        layout_r[branch].length <= LINE_LENGTH;
        layout_r[branch].base   <= LINE_ADDR_W'(unsigned'(branch * LINE_FULL));
      end
      total_r <= TOTAL_W'(QAM64_BRANCHES * LINE_FULL);
      fits_r  <= 1'b0;
    end else if (qam64_write) begin
      layout_r <= layout_nxt;
      total_r  <= total_nxt;
      fits_r   <= (int'(total_nxt) <= LINE_DEPTH);
    end
  end

  assign o_qam64_layout = layout_r;
  assign o_qam64_fits   = fits_r;

  // response one cycle after the request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_r <= 1'b0;
    end else begin
      ack_r <= serve;
    end
  end

  always_ff @(posedge i_clk) begin
    if (serve) begin
      err_r   <= refused;
      rdata_r <= (refused || i_tbus_req.write) ? '0 : entry;
    end
  end

  assign o_tbus_rsp.ack   = ack_r;
  assign o_tbus_rsp.err   = ack_r && err_r;
  assign o_tbus_rsp.rdata = ack_r ? rdata_r : '0;

`ifndef SYNTHESIS
  zk_line_layout_t layout_check;
  logic [TOTAL_W-1:0] total_check;

  always_comb begin
    total_check = '0;
    for (int branch = 0; branch < QAM64_BRANCHES; branch++) begin
      layout_check[branch].length = LINE_LENGTH - qam64_r[branch];
      layout_check[branch].base   = total_check[LINE_ADDR_W-1:0];
      total_check                 = total_check + TOTAL_W'(layout_check[branch].length);
    end
  end

  a_ack_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_r |=> !ack_r);
  a_layout_matches_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      layout_r == layout_check && total_r == total_check);
  a_no_write_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(qam64_write && i_qam64_in_use) && !(dqpsk_write && i_dqpsk_in_use));
`endif

endmodule
