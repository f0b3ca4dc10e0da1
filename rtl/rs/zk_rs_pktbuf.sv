module zk_rs_pktbuf
  import zk_pkg::*;
  import zk_rs_pkg::*;
#(
    parameter  int LAYERS  = zk_build_pkg::LAYERS,
    localparam int LAYER_W = (LAYERS > 1) ? $clog2(LAYERS) : 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_test_mode,
    // descrambled bytes
    input  logic                      i_valid,
    input  logic        [LAYER_W-1:0] i_layer,
    input  logic                      i_store,
    input  logic                      i_last,
    input  logic        [        7:0] i_data,
    input  logic        [ LAYERS-1:0] i_reserve,
    input  logic        [ LAYERS-1:0] i_abandon,
    output logic        [ LAYERS-1:0] o_room,
    output logic        [ LAYERS-1:0] o_result_free,
    // decoder results
    input  logic                      i_bm_valid,
    input  logic        [LAYER_W-1:0] i_bm_layer,
    input  locator_t                  i_bm_lambda,
    input  evaluator_t                i_bm_omega,
    input  cw_meta_t                  i_bm_meta,
    input  logic                      i_verdict_valid,
    input  logic        [LAYER_W-1:0] i_verdict_layer,
    input  logic                      i_verdict_correctable,
    // error values
    output logic                      o_forney_load,
    output locator_t                  o_forney_lambda,
    output evaluator_t                o_forney_omega,
    output logic                      o_forney_step,
    input  gf_t                       i_forney_error,
    // packets
    output logic                      o_pkt_valid,
    input  logic                      i_pkt_ready,
    output logic        [        7:0] o_pkt_data,
    output zk_pkt_tag_t               o_pkt_tag,
    // a packet being sent or waiting, or a codeword waiting for its verdict
    output logic                      o_busy
);

  localparam int FIFO_DEPTH = 8;
  localparam int FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int FIFO_COUNT_W = FIFO_PTR_W + 1;
  localparam int TEI_BYTE = 1;
  localparam int TEI_BIT = 7;

  typedef struct packed {
    logic [7:0]  data;
    zk_pkt_tag_t tag;
  } fifo_entry_t;

  // what follows one issued byte down the read pipeline
  typedef struct packed {
    logic        sync;
    logic        tei;
    zk_pkt_tag_t tag;
  } read_slot_t;

  // per-layer ring state
  logic [RING_ADDR_W-1:0] write_ptr_r[LAYERS];
  logic [RING_ADDR_W-1:0] read_ptr_r[LAYERS];
  logic [RING_COUNT_W-1:0] reserved_r[LAYERS];
  logic [RING_ADDR_W-1:0] written_r[LAYERS];
  logic [7:0] ring_rdata[LAYERS];

  // per-layer decoder results
  locator_t lambda_r[LAYERS];
  evaluator_t omega_r[LAYERS];
  cw_meta_t meta_r[LAYERS];
  logic [LAYERS-1:0] pending_r;
  logic [LAYERS-1:0] ready_r;
  logic [LAYERS-1:0] error_r;

  // packet being sent
  logic active_r;
  logic [LAYER_W-1:0] send_layer_r;
  logic [POS_W-1:0] send_pos_r;
  logic send_error_r;
  cw_meta_t send_meta_r;
  logic [LAYER_W-1:0] last_layer_r;

  logic [LAYER_W-1:0] pick;
  logic [LAYER_W-1:0] cur_layer;
  logic [POS_W-1:0] cur_pos;
  logic cur_error;
  cw_meta_t cur_meta;
  logic can_send;
  logic credit;
  logic conflict;
  logic issue;
  logic issue_read;
  logic [LAYER_W-1:0] write_layer;
  logic write;
  read_slot_t issue_slot;

  // read pipeline
  logic [2:0] slot_valid_r;
  read_slot_t slot_r[3];
  logic [7:0] data1_r;
  logic [7:0] data2_r;
  logic [LAYER_W-1:0] read_layer_r;

  // output fifo
  fifo_entry_t fifo_r[FIFO_DEPTH];
  logic [FIFO_PTR_W-1:0] fifo_head_r;
  logic [FIFO_PTR_W-1:0] fifo_tail_r;
  logic [FIFO_COUNT_W-1:0] fifo_count_r;
  logic [FIFO_COUNT_W-1:0] used_r;
  logic push;
  logic pop;
  fifo_entry_t push_entry;

  assign write_layer = i_layer;
  assign write = i_valid && i_store;

  // round-robin pick of a decoded packet after the layer sent last
  always_comb begin
    pick = last_layer_r;
    for (int offset = LAYERS; offset >= 1; offset--) begin
      int candidate;
      candidate = int'(last_layer_r) + offset;
      if (candidate >= LAYERS) candidate = candidate - LAYERS;
      if (ready_r[candidate]) pick = LAYER_W'(unsigned'(candidate));
    end
  end

  assign cur_layer = active_r ? send_layer_r : pick;
  assign cur_pos = active_r ? send_pos_r : '0;
  assign cur_error = active_r ? send_error_r : error_r[pick];
  assign cur_meta = active_r ? send_meta_r : meta_r[pick];
  assign can_send = active_r || (|ready_r);
  assign credit = used_r < FIFO_COUNT_W'(unsigned'(FIFO_DEPTH));
  // the write of the byte pipeline has the ring port first
  assign conflict = write && (write_layer == cur_layer);
  assign issue = can_send && credit && ((cur_pos == '0) || !conflict);
  assign issue_read = issue && (cur_pos != '0);

  always_comb begin
    issue_slot                  = '0;
    issue_slot.sync             = cur_pos == '0;
    issue_slot.tei              = cur_error && (cur_pos == POS_W'(unsigned'(TEI_BYTE)));
    issue_slot.tag.layer        = zk_layer_e'(cur_layer);
    issue_slot.tag.packet_start = cur_pos == '0;
    issue_slot.tag.packet_end   = cur_pos == POS_W'(unsigned'(STORED_LAST));
    issue_slot.tag.frame_start  = cur_meta.frame_first;
    issue_slot.tag.frame        = cur_meta.frame;
    issue_slot.tag.skip         = cur_meta.skip;
    issue_slot.tag.epoch        = cur_meta.epoch;
    issue_slot.tag.error        = cur_error;
  end

  // sender state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= 1'b0;
      send_pos_r   <= '0;
      last_layer_r <= '0;
    end else if (issue) begin
      active_r <= cur_pos != POS_W'(unsigned'(STORED_LAST));
      send_pos_r <= (cur_pos == POS_W'(unsigned'(STORED_LAST))) ? '0 : cur_pos + POS_W'(unsigned'(1));
      if (cur_pos == '0) last_layer_r <= cur_layer;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue && (cur_pos == '0)) begin
      send_layer_r <= cur_layer;
      send_error_r <= cur_error;
      send_meta_r  <= cur_meta;
    end
  end

  assign o_forney_load   = issue && (cur_pos == '0);
  assign o_forney_lambda = lambda_r[cur_layer];
  assign o_forney_omega  = omega_r[cur_layer];
  assign o_forney_step   = issue_read;

  // per layer results, ring pointers and ram
  for (genvar layer_index = 0; layer_index < LAYERS; layer_index++) begin : g_layer
    logic bm_hit;
    logic verdict_hit;
    logic taken;
    logic write_hit;
    logic read_hit;
    logic last_hit;
    logic [RING_COUNT_W-1:0] reserved_nxt;
    assign bm_hit = i_bm_valid && (i_bm_layer == LAYER_W'(unsigned'(layer_index)));
    assign verdict_hit = i_verdict_valid && (i_verdict_layer == LAYER_W'(unsigned'(layer_index)));
    assign taken = issue && (cur_pos == '0) && (cur_layer == LAYER_W'(unsigned'(layer_index)));
    assign write_hit = write && (write_layer == LAYER_W'(unsigned'(layer_index)));
    assign read_hit = issue_read && (cur_layer == LAYER_W'(unsigned'(layer_index)));
    assign last_hit = i_valid && i_last && (write_layer == LAYER_W'(unsigned'(layer_index)));

    always_ff @(posedge i_clk) begin
      if (bm_hit) begin
        lambda_r[layer_index] <= i_bm_lambda;
        omega_r[layer_index]  <= i_bm_omega;
        meta_r[layer_index]   <= i_bm_meta;
      end
      if (verdict_hit) error_r[layer_index] <= !i_verdict_correctable;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pending_r[layer_index] <= 1'b0;
        ready_r[layer_index]   <= 1'b0;
      end else begin
        if (bm_hit) pending_r[layer_index] <= 1'b1;
        else if (verdict_hit) pending_r[layer_index] <= 1'b0;
        if (verdict_hit) ready_r[layer_index] <= 1'b1;
        else if (taken) ready_r[layer_index] <= 1'b0;
      end
    end

    logic [ RING_ADDR_W-1:0] write_ptr_nxt;
    logic [ RING_ADDR_W-1:0] read_ptr_nxt;
    logic [ RING_ADDR_W-1:0] written_nxt;
    logic [ RING_ADDR_W-1:0] write_ptr_reset;
    logic [ RING_ADDR_W-1:0] read_ptr_reset;
    logic [ RING_ADDR_W-1:0] written_reset;
    logic [RING_COUNT_W-1:0] reserved_reset;

    // a codeword cut short by a restart gives back the places it took
    always_comb begin
      reserved_nxt = reserved_r[layer_index];
      if (i_reserve[layer_index]) reserved_nxt = reserved_nxt + RING_COUNT_W'(unsigned'(1));
      if (read_hit) reserved_nxt = reserved_nxt - RING_COUNT_W'(unsigned'(1));
      if (i_abandon[layer_index])
        reserved_nxt = reserved_nxt - RING_COUNT_W'(written_r[layer_index]);
    end

    always_comb begin
      write_ptr_nxt = write_ptr_r[layer_index];
      written_nxt   = written_r[layer_index];
      if (i_abandon[layer_index]) begin
        write_ptr_nxt = (write_ptr_r[layer_index] >= written_r[layer_index]) ?
            write_ptr_r[layer_index] - written_r[layer_index] :
            write_ptr_r[layer_index] + RING_ADDR_W'(unsigned'(RING_DEPTH)) - written_r[layer_index];
        written_nxt = '0;
      end else if (write_hit) begin
        write_ptr_nxt = (write_ptr_r[layer_index] == RING_ADDR_W'(unsigned'(RING_DEPTH - 1))) ?
            '0 : write_ptr_r[layer_index] + RING_ADDR_W'(unsigned'(1));
        written_nxt = written_r[layer_index] + RING_ADDR_W'(unsigned'(1));
      end else if (last_hit) begin
        written_nxt = '0;
      end
    end

    always_comb begin
      read_ptr_nxt = read_ptr_r[layer_index];
      if (read_hit) begin
        read_ptr_nxt = (read_ptr_r[layer_index] == RING_ADDR_W'(unsigned'(RING_DEPTH - 1))) ?
            '0 : read_ptr_r[layer_index] + RING_ADDR_W'(unsigned'(1));
      end
    end

    // The ring counters take their synchronous reset through library gates. Mapped into the
    // next-state logic, the reset can become a select on the counter's own bit, which then
    // stays unknown through reset in a gate-level simulation started from X.
    zk_reset_mask #(
        .WIDTH(RING_ADDR_W)
    ) u_write_ptr_reset (
        .i_rst_n(i_rst_n),
        .i_data (write_ptr_nxt),
        .o_data (write_ptr_reset)
    );

    zk_reset_mask #(
        .WIDTH(RING_ADDR_W)
    ) u_read_ptr_reset (
        .i_rst_n(i_rst_n),
        .i_data (read_ptr_nxt),
        .o_data (read_ptr_reset)
    );

    zk_reset_mask #(
        .WIDTH(RING_ADDR_W)
    ) u_written_reset (
        .i_rst_n(i_rst_n),
        .i_data (written_nxt),
        .o_data (written_reset)
    );

    zk_reset_mask #(
        .WIDTH(RING_COUNT_W)
    ) u_reserved_reset (
        .i_rst_n(i_rst_n),
        .i_data (reserved_nxt),
        .o_data (reserved_reset)
    );

    always_ff @(posedge i_clk) begin
      write_ptr_r[layer_index] <= write_ptr_reset;
      read_ptr_r[layer_index]  <= read_ptr_reset;
      written_r[layer_index]   <= written_reset;
      reserved_r[layer_index]  <= reserved_reset;
    end

    assign o_room[layer_index] = reserved_r[layer_index] < RING_COUNT_W'(unsigned'(RING_DEPTH));
    assign o_result_free[layer_index] = !pending_r[layer_index] && !ready_r[layer_index];

    zk_spram #(
        .DEPTH(RING_DEPTH),
        .WIDTH(8)
    ) u_ring (
        .i_clk  (i_clk),
        .i_test_mode(i_test_mode),
        .i_ce   ((write_hit || read_hit) && i_rst_n),
        .i_we   (write_hit),
        .i_addr (write_hit ? write_ptr_r[layer_index] : read_ptr_r[layer_index]),
        .i_wdata(i_data),
        .o_rdata(ring_rdata[layer_index]),
        .i_sleep(1'b0)
    );

`ifndef SYNTHESIS
    a_reserved_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        reserved_r[layer_index] <= RING_COUNT_W'(unsigned'(RING_DEPTH)));
    a_result_consumed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        bm_hit |-> !pending_r[layer_index] && !ready_r[layer_index]);
    a_verdict_after_bm :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        verdict_hit |-> pending_r[layer_index]);
    a_abandon_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_abandon[layer_index] |-> !write_hit && !i_reserve[layer_index]);
`endif
  end

  // read pipeline, the ram answers one cycle after the read and the error value three
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
    end else if (issue || (|slot_valid_r)) begin
      slot_valid_r <= {slot_valid_r[1:0], issue};
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      slot_r[0]    <= issue_slot;
      read_layer_r <= cur_layer;
    end
    if (slot_valid_r[0]) begin
      slot_r[1] <= slot_r[0];
      data1_r   <= ring_rdata[read_layer_r];
    end
    if (slot_valid_r[1]) begin
      slot_r[2] <= slot_r[1];
      data2_r   <= data1_r;
    end
  end

  // uncorrectable packets keep their bytes and get the transport error indicator
  always_comb begin
    push_entry.tag = slot_r[2].tag;
    if (slot_r[2].sync) begin
      push_entry.data = SYNC_BYTE;
    end else if (slot_r[2].tag.error) begin
      push_entry.data = data2_r;
    end else begin
      push_entry.data = data2_r ^ i_forney_error;
    end
    if (slot_r[2].tei) push_entry.data[TEI_BIT] = 1'b1;
  end

  assign push = slot_valid_r[2];
  assign pop  = o_pkt_valid && i_pkt_ready;

  always_ff @(posedge i_clk) begin
    if (push) fifo_r[fifo_tail_r] <= push_entry;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_head_r  <= '0;
      fifo_tail_r  <= '0;
      fifo_count_r <= '0;
      used_r       <= '0;
    end else begin
      if (push) fifo_tail_r <= fifo_tail_r + FIFO_PTR_W'(unsigned'(1));
      if (pop) fifo_head_r <= fifo_head_r + FIFO_PTR_W'(unsigned'(1));
      if (push || pop) fifo_count_r <= fifo_count_r + FIFO_COUNT_W'(push) - FIFO_COUNT_W'(pop);
      if (issue || pop) used_r <= used_r + FIFO_COUNT_W'(issue) - FIFO_COUNT_W'(pop);
    end
  end

  // the fifo entries have no reset, so the port reads 0 while it is empty
  assign o_pkt_valid = fifo_count_r != '0;
  assign o_pkt_data = o_pkt_valid ? fifo_r[fifo_head_r].data : '0;
  assign o_pkt_tag = o_pkt_valid ? fifo_r[fifo_head_r].tag : '0;

  assign o_busy = active_r || (ready_r != '0) || (pending_r != '0) || (slot_valid_r != '0)
      || (fifo_count_r != '0);

`ifndef SYNTHESIS
  a_fifo_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fifo_count_r <= FIFO_COUNT_W'(unsigned'(FIFO_DEPTH)) && used_r <= FIFO_COUNT_W'(unsigned'(FIFO_DEPTH)));
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> fifo_count_r < FIFO_COUNT_W'(unsigned'(FIFO_DEPTH)) || pop);
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pkt_valid && !i_pkt_ready |=> o_pkt_valid && $stable(
      o_pkt_data
  ) && $stable(
      o_pkt_tag
  ));
`endif

endmodule
