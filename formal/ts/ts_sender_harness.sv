module ts_sender_harness
  import zk_pkg::*;
(
    input logic i_clk,

    // free slot timing, slot map, arrivals, head flags, sink and datapath reset
    input logic             i_slot_pending,
    input logic             i_frame_due,
    input zk_frame_t        i_frame,
    input logic      [12:0] i_slots_per_frame,
    input zk_layer_e        i_map_layer,
    input logic      [ 2:0] i_arrive,
    input zk_frame_t        i_head_frame,
    input zk_skip_t         i_head_skip,
    input logic             i_head_error,
    input logic             i_ts_tready,
    input logic      [ 1:0] i_bank_ready,
    input logic      [ 1:0] i_bank_source,
    input logic             i_bank_active,
    input logic      [ 1:0] i_switch_source,
    input zk_epoch_t        i_epoch,
    input logic             i_dp_rst_n
);

  localparam int LAYERS = 3;
  localparam int PACKET_WORDS = 94;
  localparam int SEQ_W = 6;
  localparam int HELD_W = 2;

  logic [1:0] step = 2'd0;
  logic rst_n;
  logic dp_rst_n;

  always_ff @(posedge i_clk) begin
    if (step != 2'd3) step <= step + 2'd1;
  end

  assign rst_n = (step >= 2'd2);
  assign dp_rst_n = rst_n && i_dp_rst_n;

  logic [12:0] slots_r;

  always_ff @(posedge i_clk) begin
    if (step == 2'd0) slots_r <= i_slots_per_frame;
  end

  always_comb begin
    if (step != 2'd0) assume (slots_r != '0);
  end

  logic slot_take;
  logic map_read;
  logic map_bank;
  logic [12:0] map_slot;
  logic running;
  logic bank_in_use;
  logic bank_switch;
  logic bank_new;
  logic bank_error;
  logic [LAYERS-1:0] head_valid;
  zk_frame_t [LAYERS-1:0] head_frame;
  zk_skip_t [LAYERS-1:0] head_skip;
  logic [LAYERS-1:0] head_error;
  logic [LAYERS-1:0] purge;
  logic [LAYERS-1:0] rd_issue;
  logic [LAYERS-1:0] exempt;
  logic [LAYERS-1:0][15:0] rd_data;
  logic [LAYERS_MAX-1:0] late;
  logic tvalid;
  logic [7:0] tdata;
  logic tlast;
  logic [2:0] tuser;
  logic busy;

  zk_ts_sender u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_dp_rst_n       (dp_rst_n),
      .i_slot_pending   (i_slot_pending),
      .o_slot_take      (slot_take),
      .i_frame_due      (i_frame_due),
      .i_frame          (i_frame),
      .i_epoch          (i_epoch),
      .i_slots_per_frame(slots_r),
      .i_switch_source  (i_switch_source),
      .i_bank_active    (i_bank_active),
      .i_bank_ready     (i_bank_ready),
      .i_bank_source    (i_bank_source),
      .o_bank_switch    (bank_switch),
      .o_bank_new       (bank_new),
      .o_bank_error     (bank_error),
      .o_map_read       (map_read),
      .o_map_bank       (map_bank),
      .o_map_slot       (map_slot),
      .i_map_layer      (i_map_layer),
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
      .o_late           (late),
      .o_ts_tvalid      (tvalid),
      .i_ts_tready      (i_ts_tready),
      .o_ts_tdata       (tdata),
      .o_ts_tlast       (tlast),
      .o_ts_tuser       (tuser),
      .o_busy           (busy)
  );

  // Queue of each layer as zk_ts_queue presents it (formal/ts/ts_queue.sby): whole packets in
  // order, the head's flags held until it leaves, which is at its last word read or at a purge.
  // A datapath reset discards every packet but an exempt head, and a discarded head, which may
  // have been read from, never lends its number to a later packet. Every word read names its
  // packet and its place in the packet.
  logic [HELD_W-1:0] held_r[LAYERS];
  logic [SEQ_W-1:0] head_seq_r[LAYERS];
  logic [6:0] head_words_r[LAYERS];
  zk_frame_t head_frame_r[LAYERS];
  zk_skip_t head_skip_r[LAYERS];
  logic head_error_r[LAYERS];
  logic [15:0] read_word_r[LAYERS];
  logic [SEQ_W-1:0] read_seq_r;
  logic [LAYERS-1:0] read_last;
  logic [LAYERS-1:0] leave;
  logic [LAYERS-1:0] kept;

  always_comb begin
    for (int l = 0; l < LAYERS; l++) begin
      read_last[l] = rd_issue[l] && head_words_r[l] == 7'(PACKET_WORDS - 1);
      leave[l] = purge[l] || read_last[l];
      kept[l] = exempt[l] && !read_last[l];
      head_valid[l] = (held_r[l] != '0);
      head_frame[l] = head_frame_r[l];
      head_skip[l] = head_skip_r[l];
      head_error[l] = head_error_r[l];
      rd_data[l] = read_word_r[l];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LAYERS; l++) begin
      if (!rst_n) begin
        held_r[l] <= '0;
        head_seq_r[l] <= '0;
        head_words_r[l] <= '0;
      end else if (!dp_rst_n) begin
        held_r[l] <= HELD_W'(kept[l]);
        if (kept[l]) begin
          if (rd_issue[l]) head_words_r[l] <= head_words_r[l] + 1'b1;
        end else begin
          head_seq_r[l]   <= head_seq_r[l] + SEQ_W'(held_r[l]);
          head_words_r[l] <= '0;
        end
      end else begin
        held_r[l] <= held_r[l] + HELD_W'(i_arrive[l] && held_r[l] != '1) - HELD_W'(leave[l]);
        if (rd_issue[l]) begin
          head_words_r[l] <= head_words_r[l] + 1'b1;
        end
        if (leave[l]) begin
          head_seq_r[l]   <= head_seq_r[l] + 1'b1;
          head_words_r[l] <= '0;
        end
      end
      if (rst_n && rd_issue[l]) begin
        read_word_r[l] <= {2'(l), SEQ_W'(head_seq_r[l]), head_words_r[l][6:0], 1'b0};
      end

      // a new head shows its own flags
      if (!rst_n || leave[l] || held_r[l] == '0) begin
        head_frame_r[l] <= i_head_frame;
        head_skip_r[l]  <= i_head_skip;
        head_error_r[l] <= i_head_error;
      end
    end
  end

  // number of the packet read last, which the sender still sends after its place has left
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LAYERS; l++) begin
      if (rd_issue[l]) read_seq_r <= head_seq_r[l];
    end
  end

  // output packets: byte count, layer, and the packets each layer has accounted for, sent,
  // counted late or discarded by a datapath reset
  logic [7:0] out_byte_r;
  logic [2:0] out_user_r;
  logic [SEQ_W-1:0] out_seq_r;
  logic [SEQ_W-1:0] accounted_r[LAYERS];
  logic out_take;
  logic [2:0] user;
  logic [1:0] out_layer;
  logic on_port;
  logic [LAYERS-1:0] discard;

  assign out_take = tvalid && i_ts_tready;
  assign user = (out_byte_r == '0) ? tuser : out_user_r;
  assign out_layer = user[1:0];
  assign on_port = tvalid || (out_byte_r != '0);

`ifdef TS_FORMAL_DP_SANITY
  // deliberately wrong: a datapath reset also discards the packet on the port, so this build
  // must fail
  assign discard = '1;
`else
  assign discard = ~kept;
`endif

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      out_byte_r <= '0;
      out_user_r <= '0;
      out_seq_r  <= '0;
      for (int l = 0; l < LAYERS; l++) accounted_r[l] <= '0;
    end else begin
      if (out_take) begin
        out_byte_r <= (out_byte_r == 8'(TS_PACKET_BYTES - 1)) ? '0 : out_byte_r + 1'b1;
        if (out_byte_r == '0) begin
          out_user_r <= tuser;
          out_seq_r  <= tdata[5:0];
        end
      end
      for (int l = 0; l < LAYERS; l++) begin
        if (!dp_rst_n && discard[l]) begin
          accounted_r[l] <= head_seq_r[l] + SEQ_W'(held_r[l]);
        end else if (late[l] || (out_take && out_byte_r == '0 && tuser[1:0] == 2'(l))) begin
          accounted_r[l] <= accounted_r[l] + 1'b1;
        end
      end
    end
  end

  // the clock before, for the stream rules and the datapath reset
  logic stall_r;
  logic [11:0] stall_beat_r;
  logic dp_rst_n_r;
  logic bank_active_r;
  logic fresh_r;
  logic first_shown;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      stall_r <= 1'b0;
      dp_rst_n_r <= 1'b0;
      fresh_r <= 1'b1;
    end else begin
      stall_r <= tvalid && !i_ts_tready;
      dp_rst_n_r <= dp_rst_n;
      if (!dp_rst_n) begin
        fresh_r <= 1'b1;
      end else if (map_read) begin
        fresh_r <= 1'b0;
      end
    end
    stall_beat_r  <= {tdata, tlast, tuser};
    bank_active_r <= i_bank_active;
  end

  assign first_shown = tvalid && out_byte_r == '0 && !stall_r;

`ifdef TS_FORMAL_BANK_SANITY
  // claims that the reference outlives a datapath reset, so this build must fail
  localparam bit REF_KEPT = 1'b1;
`else
  localparam bit REF_KEPT = 1'b0;
`endif

  // bank rule: a frame's epoch is the one given with its output frame start, and it is
  // compared with the epoch of the frame reached before it since the datapath reset
  zk_epoch_t due_epoch_r;
  logic ref_valid_r;
  zk_epoch_t ref_r;
  logic change_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n || (!dp_rst_n && !REF_KEPT)) begin
      ref_valid_r <= 1'b0;
    end else if (dp_rst_n && u_dut.state_r == 3'd1) begin
      ref_valid_r <= 1'b1;
    end
    if (dp_rst_n && u_dut.state_r == 3'd1) begin
      ref_r <= due_epoch_r;
    end
    if (!dp_rst_n) begin
      due_epoch_r <= '0;
      change_r <= 1'b0;
    end else begin
      if (i_frame_due) begin
        due_epoch_r <= i_epoch;
      end
      if (u_dut.state_r == 3'd1) begin
        change_r <= ref_valid_r && (due_epoch_r != ref_r);
      end
    end
  end

  // what each byte of a layer's packet must be
  logic [15:0] word;
  logic [ 7:0] expected;
  logic [ 6:0] word_index;

`ifdef TS_FORMAL_SANITY
  // deliberately one packet ahead, so this build must fail
  localparam logic [SEQ_W-1:0] AHEAD = SEQ_W'(1);
`else
  localparam logic [SEQ_W-1:0] AHEAD = '0;
`endif

  assign word_index = out_byte_r[7:1];
  assign word = {
    out_layer, (out_byte_r == '0) ? accounted_r[out_layer] + AHEAD : out_seq_r, word_index, 1'b0
  };
  assign expected = out_byte_r[0] ? word[7:0] : word[15:8];

  // null packet of PID 0x1FFF
  function automatic logic [7:0] null_byte(input logic [7:0] index);
    return (index == 8'd0) ? 8'h47 : (index == 8'd1) ? 8'h1F : (index == 8'd3) ? 8'h10 : 8'hFF;
  endfunction

  // the packet in flight, its words and the read buffer, stated for the induction
  logic active;
  logic null_packet;
  logic [1:0] layer;
  logic [7:0] loaded;
  logic [6:0] issued;
  logic [6:0] popped;
  logic [SEQ_W-1:0] seq;
  logic taken;
  logic [2:0] in_flight;
  logic [7:0] last_index;

  function automatic logic [15:0] packet_word(
      input logic [1:0] word_layer, input logic [SEQ_W-1:0] word_seq, input logic [6:0] word_index);
    return {word_layer, word_seq, word_index, 1'b0};
  endfunction

  assign active = u_dut.send_active_r;
  assign null_packet = u_dut.send_null_r;
  assign layer = u_dut.send_layer_r;
  assign loaded = u_dut.byte_r;
  assign issued = 7'(PACKET_WORDS) - u_dut.words_left_r;
  assign popped = loaded[7:1];
  assign seq = (u_dut.words_left_r == '0) ? read_seq_r : head_seq_r[layer];
  assign taken = (loaded != '0) && (out_byte_r != '0);
  assign in_flight = 3'(u_dut.fifo_count_r) + 3'(u_dut.read_pending_r);
  assign last_index = 8'(TS_PACKET_BYTES - 1);

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      // one packet at a time, counters in range, and a packet kept past a datapath reset
      // finished before the next slot
      assert (loaded <= last_index + 1'b1 && u_dut.words_left_r <= 7'(PACKET_WORDS));
      if (active) assert (loaded <= last_index);
      if (active) assert (u_dut.state_r == 3'd5 || (u_dut.state_r == 3'd0 && u_dut.send_started_r));
      if (active && loaded == '0) assert (!u_dut.send_started_r);
      if (active && loaded != '0) assert (u_dut.send_started_r);
      if (!active || null_packet) assert (!u_dut.read_pending_r && u_dut.fifo_count_r == '0);
      if (!active) assert (u_dut.words_left_r == '0);

      // bytes taken against bytes loaded, and the register's tuser
      if (active && !tvalid) assert (out_byte_r == loaded);
      if (active && tvalid && loaded != '0) assert (out_byte_r == loaded - 1'b1);
      if (active && tvalid && loaded == '0) assert (out_byte_r == last_index);
      if (!active && tvalid) assert (out_byte_r == last_index);
      if (!active && tvalid && u_dut.state_r == 3'd5) assert (loaded == last_index + 1'b1);
      if (!active && !tvalid) assert (out_byte_r == '0);
      if (active && loaded != '0 && tvalid) assert (tuser == {u_dut.send_error_r, layer});
      if (active && taken) assert (out_user_r == {u_dut.send_error_r, layer});
      if (active && null_packet) assert (layer == 2'd3 && u_dut.words_left_r == '0);
      if (active && !null_packet) assert (layer != 2'd3);

      // words issued, buffered and sent of a layer's packet
      if (active && !null_packet) begin
        assert (u_dut.byte_low_r == loaded[0]);
        assert (issued == popped + 7'(in_flight));
        assert (in_flight <= 3'd2);
        assert (head_words_r[layer] == ((u_dut.words_left_r == '0) ? 7'd0 : issued));
        if (issued != '0 && u_dut.words_left_r != '0) assert (read_seq_r == head_seq_r[layer]);
        if (u_dut.words_left_r != '0 && issued != '0) assert (held_r[layer] != '0);
        if (u_dut.fifo_count_r != '0) assert (u_dut.fifo_head_r == packet_word(layer, seq, popped));
        if (u_dut.fifo_count_r == 2'd2) begin
          assert (u_dut.fifo_tail_r == packet_word(layer, seq, popped + 1'b1));
        end
        if (u_dut.read_pending_r)
          assert (read_word_r[layer] == packet_word(layer, seq, issued - 1'b1));
        if (tvalid && loaded != '0) begin
          assert (tdata == (loaded[0] ? packet_word(layer, seq, 7'((loaded - 1'b1) >> 1)) [15:8] :
                            packet_word(layer, seq, 7'((loaded - 1'b1) >> 1)) [7:0]));
        end
        if (taken) assert (out_seq_r == seq);
      end
      if (active && null_packet && tvalid && loaded != '0) begin
        assert (tdata == null_byte(loaded - 1'b1));
      end
      if (tvalid && out_byte_r == last_index && out_user_r[1:0] != 2'd3) begin
        assert (tdata == {7'(PACKET_WORDS - 1), 1'b0});
      end

      // slot state between a datapath reset and its first map read
      if (fresh_r) begin
        assert (u_dut.slot_r == '0 && u_dut.state_r <= 3'd2);
        if (u_dut.state_r != 3'd2) assert (!u_dut.bank_switch_r && !u_dut.bank_error_r);
        if (u_dut.state_r == 3'd2) assert (u_dut.map_bank_r == (bank_active_r ^ u_dut.bank_switch_r));
      end

      // the sender's epochs against the bank rule's
      assert (u_dut.frame_epoch_r == due_epoch_r);
      if (!REF_KEPT) begin
        assert (u_dut.map_valid_r == ref_valid_r);
        if (ref_valid_r) assert (u_dut.bank_epoch_r == ref_r);
      end

      // every layer's packets are accounted for, sent, counted late or discarded
      for (int l = 0; l < LAYERS; l++) begin
        if (active && !null_packet && layer == 2'(l)) begin
          if (u_dut.words_left_r != '0) assert (accounted_r[l] == head_seq_r[l] + SEQ_W'(taken));
          if (u_dut.words_left_r == '0) assert (accounted_r[l] == head_seq_r[l] && taken);
          assert (!late[l]);
        end else begin
          assert (accounted_r[l] == head_seq_r[l] - SEQ_W'(late[l]));
          assert (head_words_r[l] == '0);
        end
      end
    end
  end

`ifdef TS_FORMAL_DP_STALL
  // claims that no beat is stalled across a datapath reset, so this build must fail
  localparam bit NEVER_STALL_RESET = 1'b1;
`else
  localparam bit NEVER_STALL_RESET = 1'b0;
`endif

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      if (tvalid) assert (tlast == (out_byte_r == 8'(TS_PACKET_BYTES - 1)));
      if (tvalid && out_byte_r != '0) assert (tuser == out_user_r);

      // a layer's packet is its queue's next one, whole and in order, so none is sent twice
      // and none is lost but those counted late or discarded by a datapath reset
      if (tvalid && out_layer != 2'd3) assert (tdata == expected);
      if (tvalid && out_layer == 2'd3) assert (tdata == null_byte(out_byte_r));

      // only stored packets are read, and only a packet on the port is exempt
      for (int l = 0; l < LAYERS; l++) begin
        if (rd_issue[l]) assert (head_valid[l]);
        if (exempt[l]) assert (on_port && out_layer == 2'(l));
      end

      // late only for a packet left over from an earlier frame
      for (int l = 0; l < LAYERS; l++) begin
        if (purge[l] && dp_rst_n) assert (head_valid[l]);
      end

      // a beat offered stays, unchanged, until taken, and a packet once on the port goes on
      // at one byte per clock while the sink is ready
      if (stall_r) assert (tvalid && {tdata, tlast, tuser} == stall_beat_r);
      if (out_byte_r != '0) assert (tvalid);

      // no packet starts on the port in a clock after the datapath reset was low, and the
      // slot state starts again at slot 0 of a frame
      if (first_shown) assert (dp_rst_n_r);
      if (!dp_rst_n_r) assert (!running && late == '0 && !bank_switch && !bank_error);
      if (map_read && fresh_r) assert (map_slot == '0);

      // a frame switches or raises the bank error exactly when its epoch changed, and it
      // reads the active bank unless it switched
      if (bank_switch || bank_error) assert (map_read && map_slot == '0);
      if (map_read && map_slot == '0 && dp_rst_n_r) begin
        assert ((bank_switch || bank_error) == change_r);
        assert (!(bank_switch && bank_error));
        assert (map_bank == (bank_active_r ^ bank_switch));
      end

      if (NEVER_STALL_RESET) assert (!(stall_r && !dp_rst_n_r));
    end
  end

endmodule
