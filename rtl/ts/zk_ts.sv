module zk_ts
  import zk_pkg::*;
#(
    localparam int LAYERS  = zk_build_pkg::LAYERS,
    localparam int PLACES  = zk_build_pkg::TS_QUEUE_PACKETS * LAYERS,
    localparam int SLOT_W  = 13,
    localparam int WORD_W  = 16,
    localparam int DELAY_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,
    input logic i_test_mode,

    // packets from zk_rs
    input  logic              i_pkt_valid,
    output logic              o_pkt_ready,
    input  logic        [7:0] i_pkt_data,
    input  zk_pkt_tag_t       i_pkt_tag,

    // recovered sample grid and frame timing
    input logic                    i_sample_strobe,
    input logic                    i_frame_start,
    input zk_frame_t               i_frame,
    input zk_epoch_t               i_epoch,
    input zk_mode_e                i_mode,
    input zk_gi_e                  i_gi,
    input logic      [DELAY_W-1:0] i_output_delay,

    // slot-map bank state in zk_regs
    input  logic [1:0] i_switch_source,
    input  logic       i_bank_active,
    input  logic [1:0] i_bank_ready,
    input  logic [1:0] i_bank_source,
    output logic       o_bank_switch,
    output logic       o_bank_new,
    output logic       o_bank_error,

    // events
    output logic [LAYERS_MAX-1:0] o_drop,
    output logic [LAYERS_MAX-1:0] o_late,

    // table bus
    input  zk_tbus_req_t i_tbus_req,
    output zk_tbus_rsp_t o_tbus_rsp,

    // AXI4-Stream output
    output logic       o_ts_tvalid,
    input  logic       i_ts_tready,
    output logic [7:0] o_ts_tdata,
    output logic       o_ts_tlast,
    output logic [2:0] o_ts_tuser
);

  localparam logic [7:0] LAST_BYTE = 8'(TS_PACKET_BYTES - 1);

  // packet flags held with each place
  localparam int FLAG_ERROR = 0;
  localparam int FLAG_FRAME = 1;
  localparam int FLAG_SKIP = FLAG_FRAME + FRAME_W;
  localparam int FLAG_W = FLAG_SKIP + SKIP_W;

  logic dp_rst_n;
  assign dp_rst_n = i_rst_n && i_dp_rst_n;

  // clock groups, see the gates below
  logic clk;
  logic queue_clk;
  logic timer_clk;
  logic queue_busy;
  logic sender_busy;
  logic map_busy;

  logic pool_full;
  logic alloc;
  logic wr_done;
  logic [FLAG_W-1:0] alloc_flags;
  logic [LAYERS-1:0] head_valid;
  logic [LAYERS-1:0][FLAG_W-1:0] head_flags;
  zk_frame_t [LAYERS-1:0] head_frame;
  zk_skip_t [LAYERS-1:0] head_skip;
  logic [LAYERS-1:0] head_error;
  logic [LAYERS-1:0] purge;
  logic [LAYERS-1:0] rd_issue;
  logic [LAYERS-1:0] exempt;
  logic [LAYERS-1:0][WORD_W-1:0] rd_data;

  // input pairing and drop decision
  logic in_odd_r;
  logic in_accept_r;
  logic [1:0] in_layer_r;
  logic [7:0] hold_r;
  logic pend_valid_r;
  logic [1:0] pend_layer_r;
  logic pend_last_r;
  logic [WORD_W-1:0] pend_data_r;
  logic [LAYERS_MAX-1:0] drop_r;

  logic xfer;
  logic first_byte;
  logic layer_free;
  logic cur_accept;
  logic [1:0] cur_layer;
  logic pend_written;
  logic [LAYERS_MAX-1:0] drop_nxt;
  logic drop_en;

  assign o_pkt_ready = dp_rst_n && !(pend_valid_r && in_odd_r);
  assign xfer = i_pkt_valid && o_pkt_ready;
  assign first_byte = xfer && i_pkt_tag.packet_start;

  always_comb begin
    layer_free = 1'b0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (i_pkt_tag.layer == zk_layer_e'(layer)) begin
        layer_free = !pool_full;
      end
    end
  end

  assign cur_accept = i_pkt_tag.packet_start ? layer_free : in_accept_r;
  assign cur_layer = i_pkt_tag.packet_start ? i_pkt_tag.layer : in_layer_r;

  assign alloc = first_byte && layer_free;

  always_comb begin
    drop_nxt = '0;
    for (int layer = 0; layer < LAYERS_MAX; layer++) begin
      if (first_byte && i_pkt_tag.layer == zk_layer_e'(layer)) begin
        drop_nxt[layer] = !layer_free;
      end
    end
  end

  assign pend_written = wr_done;

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      in_odd_r <= 1'b0;
      in_accept_r <= 1'b0;
      in_layer_r <= '0;
    end else if (xfer) begin
      in_odd_r <= !in_odd_r;
      in_accept_r <= cur_accept;
      in_layer_r <= cur_layer;
    end
  end

  always_ff @(posedge clk) begin
    if (xfer && !in_odd_r) begin
      hold_r <= i_pkt_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      pend_valid_r <= 1'b0;
      pend_layer_r <= '0;
      pend_last_r  <= 1'b0;
    end else if (xfer && in_odd_r) begin
      pend_valid_r <= cur_accept;
      pend_layer_r <= cur_layer;
      pend_last_r  <= i_pkt_tag.packet_end;
    end else if (pend_written) begin
      pend_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (xfer && in_odd_r) begin
      pend_data_r <= {hold_r, i_pkt_data};
    end
  end

  assign drop_en = first_byte || (drop_r != '0);

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      drop_r <= '0;
    end else if (drop_en) begin
      drop_r <= drop_nxt;
    end
  end

  assign o_drop = drop_r;

  // one pool of packet places shared by the layers
  always_comb begin
    alloc_flags = '0;
    alloc_flags[FLAG_ERROR] = i_pkt_tag.error;
    alloc_flags[FLAG_FRAME+:FRAME_W] = i_pkt_tag.frame;
    alloc_flags[FLAG_SKIP+:SKIP_W] = i_pkt_tag.skip;
    for (int layer = 0; layer < LAYERS; layer++) begin
      head_error[layer] = head_flags[layer][FLAG_ERROR];
      head_frame[layer] = head_flags[layer][FLAG_FRAME+:FRAME_W];
      head_skip[layer]  = head_flags[layer][FLAG_SKIP+:SKIP_W];
    end
  end

  zk_ts_queue #(
      .LAYERS(LAYERS),
      .PLACES(PLACES),
      .FLAG_W(FLAG_W)
  ) u_queue (
      .i_clk        (queue_clk),
      .i_rst_n      (i_rst_n),
      .i_dp_rst_n   (i_dp_rst_n),
      .i_test_mode  (i_test_mode),
      .i_alloc      (alloc),
      .i_alloc_layer(i_pkt_tag.layer),
      .i_alloc_flags(alloc_flags),
      .o_full       (pool_full),
      .i_wr_valid   (pend_valid_r),
      .i_wr_data    (pend_data_r),
      .i_wr_last    (pend_last_r),
      .i_wr_layer   (pend_layer_r),
      .o_wr_done    (wr_done),
      .o_head_valid (head_valid),
      .o_head_flags (head_flags),
      .i_purge      (purge),
      .i_rd_issue   (rd_issue),
      .o_rd_data    (rd_data),
      .i_exempt     (exempt),
      .o_busy       (queue_busy)
  );

  // slot timer
  logic slot_pending;
  logic slot_take;
  logic frame_due;
  zk_frame_t due_frame;
  zk_epoch_t due_epoch;
  logic [SLOT_W-1:0] slots_per_frame;

  zk_ts_timer u_timer (
      .i_clk            (timer_clk),
      .i_rst_n          (i_rst_n),
      .i_dp_rst_n       (i_dp_rst_n),
      .i_sample_strobe  (i_sample_strobe),
      .i_frame_start    (i_frame_start),
      .i_frame          (i_frame),
      .i_epoch          (i_epoch),
      .i_output_delay   (i_output_delay),
      .i_mode           (i_mode),
      .i_gi             (i_gi),
      .i_slot_take      (slot_take),
      .o_slot_pending   (slot_pending),
      .o_frame_due      (frame_due),
      .o_frame          (due_frame),
      .o_epoch          (due_epoch),
      .o_slots_per_frame(slots_per_frame)
  );

  // slot map
  logic map_read;
  logic map_bank;
  logic [SLOT_W-1:0] map_slot;
  zk_layer_e map_layer;
  logic running;
  logic bank_in_use;

  zk_ts_slot_map u_slot_map (
      .i_clk        (clk),
      .i_rst_n      (i_rst_n),
      .i_test_mode  (i_test_mode),
      .i_tbus_req   (i_tbus_req),
      .o_tbus_rsp   (o_tbus_rsp),
      .i_running    (running),
      .i_bank_in_use(bank_in_use),
      .i_read       (map_read),
      .i_read_bank  (map_bank),
      .i_read_slot  (map_slot),
      .o_layer      (map_layer),
      .o_busy       (map_busy)
  );

  zk_ts_sender u_sender (
      .i_clk            (clk),
      .i_rst_n          (i_rst_n),
      .i_dp_rst_n       (i_dp_rst_n),
      .i_slot_pending   (slot_pending),
      .o_slot_take      (slot_take),
      .i_frame_due      (frame_due),
      .i_frame          (due_frame),
      .i_epoch          (due_epoch),
      .i_slots_per_frame(slots_per_frame),
      .i_switch_source  (i_switch_source),
      .i_bank_active    (i_bank_active),
      .i_bank_ready     (i_bank_ready),
      .i_bank_source    (i_bank_source),
      .o_bank_switch    (o_bank_switch),
      .o_bank_new       (o_bank_new),
      .o_bank_error     (o_bank_error),
      .o_map_read       (map_read),
      .o_map_bank       (map_bank),
      .o_map_slot       (map_slot),
      .i_map_layer      (map_layer),
      .o_running        (running),
      .o_bank_in_use    (bank_in_use),
      .i_head_valid     (head_valid),
      .i_head_frame     (head_frame),
      .i_head_skip      (head_skip),
      .i_head_error     (head_error),
      .o_purge          (purge),
      .o_rd_issue       (rd_issue),
      .o_exempt         (exempt),
      .i_rd_data        (rd_data),
      .o_late           (o_late),
      .o_ts_tvalid      (o_ts_tvalid),
      .i_ts_tready      (i_ts_tready),
      .o_ts_tdata       (o_ts_tdata),
      .o_ts_tlast       (o_ts_tlast),
      .o_ts_tuser       (o_ts_tuser),
      .o_busy           (sender_busy)
  );

  // the timer runs on recovered samples and frame starts, the queue on its list moves and reads
  zk_idle_cg u_timer_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(dp_rst_n),
      .i_test_mode(i_test_mode),
      .i_activity(i_sample_strobe || i_frame_start || slot_take),
      .o_clk     (timer_clk)
  );

  zk_idle_cg u_queue_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(dp_rst_n),
      .i_test_mode(i_test_mode),
      .i_activity(alloc || pend_valid_r || (rd_issue != '0) || (purge != '0) || queue_busy
          || (!dp_rst_n && exempt != '0)),
      .o_clk     (queue_clk)
  );

  zk_idle_cg u_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(dp_rst_n),
      .i_test_mode(i_test_mode),
      .i_activity(i_pkt_valid || pend_valid_r || (drop_r != '0) || sender_busy || map_busy
          || i_tbus_req.valid || map_read || frame_due),
      .o_clk     (clk)
  );

`ifndef SYNTHESIS
  // packet framing on the input
  logic [7:0] in_count_r;

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      in_count_r <= '0;
    end else if (xfer) begin
      in_count_r <= i_pkt_tag.packet_end ? '0 : in_count_r + 1'b1;
    end
  end

  a_start_first :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      xfer |-> (i_pkt_tag.packet_start == (in_count_r == '0)));
  a_end_last :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      xfer |-> (i_pkt_tag.packet_end == (in_count_r == LAST_BYTE)));
  a_input_held :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (i_pkt_valid && !o_pkt_ready) |=> (i_pkt_valid && $stable(
      {i_pkt_data, i_pkt_tag}
  )));
  a_pairs_aligned :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) first_byte |-> !in_odd_r);
  a_layer_named :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      first_byte |-> (i_pkt_tag.layer != LAYER_NULL));
  a_drop_only_full :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (first_byte && int'(i_pkt_tag.layer) < LAYERS) |-> (alloc == !pool_full));
  a_drop_unbuilt :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (first_byte && int'(i_pkt_tag.layer) >= LAYERS) |-> !alloc);
  a_alloc_first :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) alloc |-> first_byte);

  // drop pulses and stored packets, kept on the ungated clock
  localparam logic [6:0] LAST_WORD = 7'(TS_PACKET_BYTES / 2 - 1);

  logic [LAYERS_MAX-1:0] drop_check_r;
  logic [1:0] stored_open_r;
  logic [1:0] stored_layer_r[2];
  logic [6:0] stored_words_r;
  logic stored_last;

  assign stored_last = pend_written && (stored_words_r == LAST_WORD);

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      drop_check_r <= '0;
    end else begin
      drop_check_r <= (first_byte && !alloc) ? (LAYERS_MAX'(1) << i_pkt_tag.layer) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      stored_open_r  <= '0;
      stored_words_r <= '0;
    end else begin
      if (pend_written) begin
        stored_words_r <= stored_last ? '0 : stored_words_r + 1'b1;
      end
      if (stored_last) begin
        stored_layer_r[0] <= stored_layer_r[1];
      end
      if (alloc) begin
        if (stored_open_r == 2'd0 || (stored_open_r == 2'd1 && stored_last)) begin
          stored_layer_r[0] <= i_pkt_tag.layer;
        end else begin
          stored_layer_r[1] <= i_pkt_tag.layer;
        end
      end
      stored_open_r <= stored_open_r + 2'(alloc) - 2'(stored_last);
    end
  end

  a_drop_once :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) o_drop == drop_check_r);
  a_stored_bound :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) stored_open_r <= 2'd2);
  a_write_stored :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      pend_written |-> (stored_open_r != '0 && pend_layer_r == stored_layer_r[0]));
  a_write_last :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      pend_written |-> (pend_last_r == (stored_words_r == LAST_WORD)));
  a_pend_held :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (pend_valid_r && !pend_written) |=> (pend_valid_r && $stable(
      {pend_data_r, pend_layer_r, pend_last_r}
  )));
`endif

endmodule
