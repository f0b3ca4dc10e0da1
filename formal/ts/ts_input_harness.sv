module ts_input_harness
  import zk_pkg::*;
(
    input logic i_clk,

    // free choices of the packet source, the reader and the datapath reset
    input logic                  i_dp_rst_n,
    input logic                  i_valid,
    input zk_layer_e             i_layer,
    input logic                  i_tag_frame_start,
    input zk_epoch_t             i_tag_epoch,
    input logic                  i_start_read,
    input logic                  i_read_layer,
    input logic                  i_read_word,
    input logic                  i_purge,
    input logic                  i_started,
    input logic      [      1:0] i_clear,
    input logic                  i_sample_strobe,
    input logic                  i_frame_start,
    input zk_tbus_req_t          i_tbus_req,
    input logic                  i_ts_tready,
    input logic                  i_gate_miss
);

  localparam int LAYERS = zk_build_pkg::LAYERS;
  localparam int PLACES = zk_build_pkg::TS_QUEUE_PACKETS * LAYERS;
  localparam int PACKET_WORDS = TS_PACKET_BYTES / 2;
  localparam int PLACE_W = $clog2(PLACES);
  localparam int ADDR_W = $clog2(PLACES * PACKET_WORDS);
  localparam int COUNT_W = 2;
  localparam int SEQ_W = 3;
  localparam int FLAG_W = 1 + FRAME_W + SKIP_W;
  localparam int DROP_COUNT_W = 2;
  localparam logic [7:0] LAST_BYTE = 8'(TS_PACKET_BYTES - 1);
  localparam logic [6:0] LAST_WORD = 7'(PACKET_WORDS - 1);

  logic [1:0] step = 2'd0;
  logic rst_n;
  logic dp_rst_n;

  always_ff @(posedge i_clk) begin
    if (step != 2'd3) step <= step + 2'd1;
  end

  assign rst_n = (step >= 2'd2);
  assign dp_rst_n = rst_n && i_dp_rst_n;

  // A packet of sequence number s carries s in its flags, and every word carries its index,
  // its layer, s and whether the packet is to be dropped, so a word in the wrong place shows.
  function automatic logic [FLAG_W-1:0] packet_flags(input logic [SEQ_W-1:0] seq);
    return {1'b0, seq, seq[2:1], seq[0]};
  endfunction

  function automatic logic [15:0] packet_word(input logic [6:0] index, input logic [1:0] layer,
                                              input logic dropped, input logic [SEQ_W-1:0] seq);
    return {1'b0, index, layer, dropped, 2'b00, seq};
  endfunction

  logic pkt_valid;
  logic pkt_ready;
  logic [7:0] pkt_data;
  zk_pkt_tag_t pkt_tag;
  logic [LAYERS_MAX-1:0] drop;
  logic [LAYERS_MAX-1:0] late;
  logic tvalid;
  logic [7:0] tdata;
  logic tlast;
  logic [2:0] tuser;
  logic bank_switch;
  logic bank_new;
  logic bank_error;
  zk_tbus_rsp_t tbus_rsp;

  zk_ts u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_dp_rst_n     (dp_rst_n),
      .i_test_mode    (1'b0),
      .i_pkt_valid    (pkt_valid),
      .o_pkt_ready    (pkt_ready),
      .i_pkt_data     (pkt_data),
      .i_pkt_tag      (pkt_tag),
      .i_sample_strobe(i_sample_strobe),
      .i_frame_start  (i_frame_start),
      .i_frame        ('0),
      .i_epoch        ('0),
      .i_mode         (zk_mode_e'(0)),
      .i_gi           (zk_gi_e'(0)),
      .i_output_delay (8'd2),
      .i_switch_source(2'b00),
      .i_bank_active  (1'b0),
      .i_bank_ready   (2'b00),
      .i_bank_source  (2'b00),
      .o_bank_switch  (bank_switch),
      .o_bank_new     (bank_new),
      .o_bank_error   (bank_error),
      .o_drop         (drop),
      .o_late         (late),
      .i_tbus_req     (i_tbus_req),
      .o_tbus_rsp     (tbus_rsp),
      .o_ts_tvalid    (tvalid),
      .i_ts_tready    (i_ts_tready),
      .o_ts_tdata     (tdata),
      .o_ts_tlast     (tlast),
      .o_ts_tuser     (tuser)
  );

  // packet source, shaped like zk_rs: whole packets of 188 bytes, a byte offered and not
  // taken is offered again unchanged, and a datapath reset restarts at a packet start
  logic gen_active_r;
  logic [7:0] gen_byte_r;
  zk_layer_e gen_layer_r;
  logic gen_frame_start_r;
  zk_epoch_t gen_epoch_r;
  logic [SEQ_W-1:0] gen_seq_r;
  logic gen_dropped_r;
  logic held_r;
  logic [SEQ_W-1:0] stored_seq_r[4];

  zk_layer_e layer;
  logic frame_start;
  zk_epoch_t epoch;
  logic [SEQ_W-1:0] seq;
  logic dropped;
  logic xfer;
  logic first;
  logic layer_built;
  logic place_free;
  logic store;

  assign layer = (gen_active_r || held_r) ? gen_layer_r : i_layer;
  assign frame_start = (gen_active_r || held_r) ? gen_frame_start_r : i_tag_frame_start;
  assign epoch = (gen_active_r || held_r) ? gen_epoch_r : i_tag_epoch;
  assign seq = gen_active_r ? gen_seq_r : stored_seq_r[layer];
  assign dropped = gen_active_r ? gen_dropped_r : !store;

  always_comb begin
    assume (i_layer != LAYER_NULL);
  end

  assign pkt_valid = dp_rst_n && (i_valid || held_r);
  assign pkt_data = gen_byte_r[0] ? packet_word(gen_byte_r[7:1], layer, dropped, seq)[7:0] :
      packet_word(gen_byte_r[7:1], layer, dropped, seq)[15:8];

  always_comb begin
    pkt_tag = '0;
    pkt_tag.layer = layer;
    pkt_tag.packet_start = (gen_byte_r == '0);
    pkt_tag.packet_end = (gen_byte_r == LAST_BYTE);
    pkt_tag.frame_start = frame_start;
    pkt_tag.frame = seq[2:1];
    pkt_tag.skip = SKIP_W'(seq);
    pkt_tag.epoch = epoch;
    pkt_tag.error = seq[0];
  end

  assign xfer = pkt_valid && pkt_ready;
  assign first = xfer && (gen_byte_r == '0);

  // the drop rule: a place is free unless every place is held, and one released in this
  // clock does not count
  logic [COUNT_W-1:0] model_used_r;

  assign layer_built = (int'(layer) < LAYERS);
  assign place_free = (model_used_r != COUNT_W'(PLACES));
  assign store = layer_built && place_free;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      gen_active_r <= 1'b0;
      gen_byte_r <= '0;
      gen_layer_r <= LAYER_A;
      gen_frame_start_r <= 1'b0;
      gen_epoch_r <= '0;
      gen_seq_r <= '0;
      gen_dropped_r <= 1'b0;
      held_r <= 1'b0;
      for (int l = 0; l < 4; l++) stored_seq_r[l] <= '0;
    end else if (!dp_rst_n) begin
      gen_active_r <= 1'b0;
      gen_byte_r <= '0;
      held_r <= 1'b0;
    end else begin
      held_r <= pkt_valid && !pkt_ready;
      gen_layer_r <= layer;
      gen_frame_start_r <= frame_start;
      gen_epoch_r <= epoch;
      if (xfer) begin
        gen_byte_r <= (gen_byte_r == LAST_BYTE) ? '0 : gen_byte_r + 1'b1;
        gen_active_r <= (gen_byte_r != LAST_BYTE);
      end
      if (first) begin
        gen_seq_r <= seq;
        gen_dropped_r <= !store;
        if (store) stored_seq_r[layer] <= stored_seq_r[layer] + 1'b1;
      end
    end
  end

  // reader in place of the cut sender
  logic [LAYERS-1:0] head_valid;
  logic [LAYERS-1:0][FLAG_W-1:0] head_flags;
  logic [LAYERS-1:0][SEQ_W-1:0] taken_seq;
  logic [LAYERS-1:0] rd_issue;
  logic [LAYERS-1:0] purge;
  logic [LAYERS-1:0] exempt;
  logic start_read;
  logic purge_any;
  logic read_issue;
  logic read_done;
  logic keep;
  logic reading;
  logic read_layer;
  logic [6:0] issued;
  logic [LAYERS-1:0][SEQ_W-1:0] expect_seq;
  logic resync;
  logic [SEQ_W-1:0] resync_seq;
  logic consumed;

  assign head_valid = u_dut.head_valid;
  assign head_flags = u_dut.head_flags;

  always_comb begin
    for (int l = 0; l < LAYERS; l++) taken_seq[l] = stored_seq_r[l];
  end

  ts_pool_reader #(
      .PACKET_WORDS(PACKET_WORDS),
      .SEQ_W       (SEQ_W)
  ) u_reader (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_dp_rst_n  (dp_rst_n),
      .i_start_read(i_start_read),
      .i_read_layer(i_read_layer),
      .i_read_word (i_read_word),
      .i_purge     (i_purge),
      .i_started   (i_started),
      .i_head_valid(head_valid),
      .i_taken_seq (taken_seq),
      .o_rd_issue  (rd_issue),
      .o_purge     (purge),
      .o_exempt    (exempt),
      .o_start_read(start_read),
      .o_purge_any (purge_any),
      .o_read_issue(read_issue),
      .o_read_done (read_done),
      .o_keep      (keep),
      .o_reading   (reading),
      .o_read_layer(read_layer),
      .o_issued    (issued),
      .o_expect_seq(expect_seq),
      .o_resync    (resync),
      .o_resync_seq(resync_seq)
  );

  assign consumed = read_done || purge_any;

  // the sender is cut from the design, and its queue side follows the reader
  always_comb begin
    assume (u_dut.rd_issue == rd_issue);
    assume (u_dut.purge == purge);
    assume (u_dut.exempt == exempt);
  end

  // stored packets not yet whole in the pool, oldest first, with the place each took
  logic [1:0] pending_r;
  zk_layer_e pend_layer_r[2];
  logic [SEQ_W-1:0] pend_seq_r[2];
  logic [PLACE_W-1:0] pend_place_r[2];
  logic [6:0] written_r;
  logic [COUNT_W-1:0] model_ready_r[LAYERS];
  logic ram_write;
  logic last_write;
  logic [LAYERS-1:0] completed;

  assign ram_write = u_dut.u_queue.u_ram.i_ce && u_dut.u_queue.u_ram.i_we;
  assign last_write = ram_write && (written_r == LAST_WORD);

  always_comb begin
    for (int l = 0; l < LAYERS; l++) begin
      completed[l] = last_write && (pend_layer_r[0] == zk_layer_e'(l));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      pending_r <= '0;
      written_r <= '0;
      model_used_r <= '0;
      for (int l = 0; l < LAYERS; l++) model_ready_r[l] <= '0;
    end else if (!dp_rst_n) begin
      pending_r <= '0;
      written_r <= '0;
      model_used_r <= COUNT_W'(keep && !read_done);
      for (int l = 0; l < LAYERS; l++) begin
        model_ready_r[l] <= COUNT_W'(exempt[l] && !read_done);
      end
    end else begin
      model_used_r <= model_used_r + COUNT_W'(first && store) - COUNT_W'(consumed);
      for (int l = 0; l < LAYERS; l++) begin
        model_ready_r[l] <= model_ready_r[l] + COUNT_W'(completed[l]) -
            COUNT_W'(rd_issue[l] && read_done) - COUNT_W'(purge[l]);
      end

      if (ram_write) begin
        written_r <= last_write ? '0 : written_r + 1'b1;
      end
      if (last_write) begin
        pend_layer_r[0] <= pend_layer_r[1];
        pend_seq_r[0]   <= pend_seq_r[1];
        pend_place_r[0] <= pend_place_r[1];
      end
      if (first && store) begin
        if (pending_r == 2'd0 || (pending_r == 2'd1 && last_write)) begin
          pend_layer_r[0] <= layer;
          pend_seq_r[0]   <= seq;
          pend_place_r[0] <= u_dut.u_queue.free_head_r;
        end else begin
          pend_layer_r[1] <= layer;
          pend_seq_r[1]   <= seq;
          pend_place_r[1] <= u_dut.u_queue.free_head_r;
        end
      end
      pending_r <= pending_r + 2'(first && store) - 2'(last_write);
    end
  end

  // drop count, counted as zk_regs counts o_drop
  logic counters_clk;
  logic [LAYERS-1:0][DROP_COUNT_W-1:0] drop_count;
  logic [LAYERS_MAX-1:0] drop_expect_r;
  logic [DROP_COUNT_W-1:0] model_count_r[LAYERS];

  zk_idle_cg u_counters_gate (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_dp_rst_n (1'b1),
      .i_test_mode(1'b0),
      .i_activity ((drop[LAYERS-1:0] != '0) || (i_clear != '0)),
      .o_clk      (counters_clk)
  );

  zk_regs_counters #(
      .COUNTERS(LAYERS),
      .WIDTH   (DROP_COUNT_W)
  ) u_counters (
      .i_clk      (counters_clk),
      .i_rst_n    (rst_n),
      .i_increment(drop[LAYERS-1:0]),
      .i_clear    (i_clear),
      .o_count    (drop_count)
  );

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      drop_expect_r <= '0;
      for (int l = 0; l < LAYERS; l++) model_count_r[l] <= '0;
    end else begin
      drop_expect_r <= '0;
      if (first && !store) drop_expect_r[layer] <= 1'b1;
      for (int l = 0; l < LAYERS; l++) begin
        if (i_clear[l]) begin
          model_count_r[l] <= DROP_COUNT_W'(drop_expect_r[l]);
        end else if (drop_expect_r[l] && model_count_r[l] != '1) begin
          model_count_r[l] <= model_count_r[l] + 1'b1;
        end
      end
    end
  end


  // Each must-fail build claims that one thing is unreachable, an overflow drop or a packet
  // stored into a place a read has released, or expects every word read one packet ahead, and
  // checks nothing else.
`ifdef TS_FORMAL_DROP
  localparam bit NEVER_DROP = 1'b1;
`else
  localparam bit NEVER_DROP = 1'b0;
`endif
`ifdef TS_FORMAL_REUSE
  localparam bit NEVER_REUSE = 1'b1;
`else
  localparam bit NEVER_REUSE = 1'b0;
`endif
`ifdef TS_FORMAL_WORDS_AHEAD
  localparam bit WORDS_AHEAD = 1'b1;
`else
  localparam bit WORDS_AHEAD = 1'b0;
`endif
  localparam bit READ_ALL = NEVER_REUSE || WORDS_AHEAD;
  localparam bit CHECK_ALL = !NEVER_DROP && !NEVER_REUSE && !WORDS_AHEAD;

  logic released_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      released_r <= 1'b0;
    end else if (read_done && dp_rst_n) begin
      released_r <= 1'b1;
    end
  end

  // The claims hold on one steady stream of layer A packets, so the search is short: the drop
  // with nothing read, the reuse and the words with the reader taking every word it can.
  always_comb begin
    if (!CHECK_ALL) begin
      assume (i_dp_rst_n && i_valid && i_layer == LAYER_A && i_clear == '0);
      assume (i_read_layer == 1'b0 && !i_purge);
      assume (i_start_read == READ_ALL && i_read_word == READ_ALL);
    end
    if (rst_n) begin
      if (NEVER_DROP) assert (drop[LAYERS-1:0] == '0);
      if (NEVER_REUSE) assert (!(first && store && released_r));
    end
  end

  // next word of the oldest stored packet not yet whole
  logic [ADDR_W-1:0] expect_addr;

  assign expect_addr = ADDR_W'(pend_place_r[0]) * ADDR_W'(PACKET_WORDS) + ADDR_W'(written_r);

  // the input side, the pool and the reader against the model, stated for the induction
  logic [SEQ_W-1:0] next_seq[LAYERS];
  logic [COUNT_W-1:0] pending_on[LAYERS];
  logic [6:0] paired;
  logic current_stored;
  logic newest;

  always_comb begin
    for (int l = 0; l < LAYERS; l++) begin
      next_seq[l] = (resync && read_layer == l[0]) ? resync_seq : expect_seq[l] + 1'b1;
      pending_on[l] = COUNT_W'(pending_r != '0 && pend_layer_r[0] == zk_layer_e'(l)) +
          COUNT_W'(pending_r == 2'd2 && pend_layer_r[1] == zk_layer_e'(l));
    end
  end

  assign paired = gen_byte_r[7:1];
  assign current_stored = gen_active_r && !gen_dropped_r;
  assign newest = (pending_r == 2'd2);

  // the datapath reset at the last clock, which the gates compare with to wake once
  logic dp_last_r;

  always_ff @(posedge i_clk) begin
    dp_last_r <= dp_rst_n;
  end

  always_comb begin
    if (rst_n && CHECK_ALL) begin
      // a group the gate keeps stopped under a datapath reset holds its reset state
      assert (u_dut.u_gate.dp_rst_n_r == dp_last_r);
      assert (u_dut.u_queue_gate.dp_rst_n_r == dp_last_r);
      assert (u_dut.u_timer_gate.dp_rst_n_r == dp_last_r);
      if (!dp_last_r) begin
        assert (gen_byte_r == '0 && pending_r == '0);
        assert (model_used_r == COUNT_W'(reading) && resync == reading);
        if (reading) assert (u_reader.started_r && issued != '0);
      end

      // source and pairing
      assert (gen_byte_r <= LAST_BYTE);
      assert (gen_active_r == (gen_byte_r != '0));
      assert (gen_layer_r != LAYER_NULL);
      assert (u_dut.in_odd_r == gen_byte_r[0]);
      if (gen_active_r) begin
        assert (u_dut.in_layer_r == gen_layer_r);
        assert (u_dut.in_accept_r == !gen_dropped_r);
        if (int'(gen_layer_r) >= LAYERS) assert (gen_dropped_r);
      end
      if (gen_byte_r[0]) assert (u_dut.hold_r == {1'b0, paired});

      // records of stored packets against the word waiting for the port
      assert (written_r <= LAST_WORD);
      if (pending_r == '0) assert (written_r == '0);
      if (u_dut.pend_valid_r) begin
        assert (pending_r != '0);
        assert (u_dut.pend_layer_r == pend_layer_r[0]);
        assert (u_dut.pend_last_r == (written_r == LAST_WORD));
        assert (u_dut.pend_data_r == packet_word(written_r, pend_layer_r[0], 1'b0, pend_seq_r[0]));
      end
      if (current_stored) begin
        assert (pending_r != '0);
        assert (pend_layer_r[newest] == gen_layer_r);
        assert (pend_seq_r[newest] == gen_seq_r);
        assert (gen_seq_r == stored_seq_r[gen_layer_r] - 1'b1);
      end
      if (current_stored && pending_r == 2'd1) begin
        assert (7'(written_r) + 7'(u_dut.pend_valid_r) == paired);
      end
      if (pending_r == 2'd2 || (!current_stored && pending_r == 2'd1)) begin
        assert (u_dut.pend_valid_r && written_r == LAST_WORD);
      end
      if (pending_r == 2'd2) assert (current_stored && paired == '0);
      for (int k = 0; k < 2; k++) begin
        if (pending_r > 2'(k)) assert (int'(pend_layer_r[k]) < LAYERS);
      end

      // write address
      assert (u_dut.u_queue.wr_start_r == (written_r == '0));
      if (written_r != '0) assert (u_dut.u_queue.wr_addr_r == expect_addr);
      if (u_dut.u_queue.base_pending_r) begin
        assert (pending_r != '0 && current_stored && gen_byte_r == 8'd1);
        assert (u_dut.u_queue.wr_place_r == pend_place_r[newest]);
      end
      if (pending_r == 2'd1 && written_r == '0 && !u_dut.u_queue.base_pending_r) begin
        assert (u_dut.u_queue.wr_base_r == ADDR_W'(pend_place_r[0]) * ADDR_W'(PACKET_WORDS));
      end
      if (pending_r == 2'd2 && !u_dut.u_queue.base_pending_r) begin
        assert (u_dut.u_queue.wr_base_r == ADDR_W'(pend_place_r[1]) * ADDR_W'(PACKET_WORDS));
      end

      // counts of the pool
      assert (model_used_r <= COUNT_W'(PLACES));
      assert (u_dut.u_queue.free_count_r == COUNT_W'(PLACES) - model_used_r);
      assert (3'(model_used_r) == 3'(u_dut.u_queue.used_r[0]) + 3'(u_dut.u_queue.used_r[1]));
      for (int l = 0; l < LAYERS; l++) begin
        assert (u_dut.u_queue.used_r[l] <= COUNT_W'(PLACES));
        assert (3'(u_dut.u_queue.used_r[l]) == 3'(model_ready_r[l]) + 3'(pending_on[l]));
        assert (u_dut.u_queue.ready_r[l] == model_ready_r[l]);
      end

      // lists of two places: the free list and each layer's list hold different places
      if (u_dut.u_queue.free_count_r == 2'd1) begin
        assert (u_dut.u_queue.free_tail_r == u_dut.u_queue.free_head_r);
      end
      if (u_dut.u_queue.free_count_r == 2'd2) begin
        assert (u_dut.u_queue.free_tail_r != u_dut.u_queue.free_head_r);
        assert (u_dut.u_queue.link_r[u_dut.u_queue.free_head_r] == u_dut.u_queue.free_tail_r);
      end
      for (int l = 0; l < LAYERS; l++) begin
        if (u_dut.u_queue.used_r[l] == 2'd1) begin
          assert (u_dut.u_queue.tail_r[l] == u_dut.u_queue.head_r[l]);
          if (u_dut.u_queue.free_count_r == 2'd1) begin
            assert (u_dut.u_queue.head_r[l] != u_dut.u_queue.free_head_r);
          end
        end
        if (u_dut.u_queue.used_r[l] == 2'd2) begin
          assert (u_dut.u_queue.tail_r[l] != u_dut.u_queue.head_r[l]);
          assert (u_dut.u_queue.link_r[u_dut.u_queue.head_r[l]] == u_dut.u_queue.tail_r[l]);
        end
      end
      if (u_dut.u_queue.used_r[0] == 2'd1 && u_dut.u_queue.used_r[1] == 2'd1) begin
        assert (u_dut.u_queue.head_r[0] != u_dut.u_queue.head_r[1]);
      end

      // each layer's places hold its packets in order, the newest ones still being written
      for (int l = 0; l < LAYERS; l++) begin
        if (u_dut.u_queue.used_r[l] == '0) assert (stored_seq_r[l] == expect_seq[l]);
        if (u_dut.u_queue.used_r[l] == 2'd1) assert (stored_seq_r[l] == next_seq[l]);
        if (u_dut.u_queue.used_r[l] == 2'd2) assert (stored_seq_r[l] == next_seq[l] + 1'b1);
        if (u_dut.u_queue.used_r[l] != '0) begin
          assert (u_dut.u_queue.flags_r[u_dut.u_queue.head_r[l]] == packet_flags(expect_seq[l]));
        end
        if (u_dut.u_queue.used_r[l] == 2'd2) begin
          assert (u_dut.u_queue.flags_r[u_dut.u_queue.tail_r[l]] == packet_flags(next_seq[l]));
        end
      end
      if (pending_r != '0) begin
        assert (u_dut.u_queue.tail_r[pend_layer_r[newest]] == pend_place_r[newest]);
      end
      if (pending_r == 2'd2) begin
        if (pend_layer_r[0] == pend_layer_r[1]) begin
          assert (u_dut.u_queue.head_r[pend_layer_r[0]] == pend_place_r[0]);
        end else begin
          assert (u_dut.u_queue.tail_r[pend_layer_r[0]] == pend_place_r[0]);
        end
      end

      // reader
      assert (u_dut.u_queue.rd_word_r == (reading ? issued : '0));
      if (reading) begin
        assert (issued <= LAST_WORD);
        assert (model_ready_r[read_layer] != '0);
      end
      if (resync) assert (reading && issued != '0);
    end
  end

  // properties
  always_comb begin
    if (rst_n && CHECK_ALL) begin
      // every packet offered is stored or dropped by the rule, on its own layer
      if (first) begin
        assert (u_dut.u_queue.i_alloc == store);
      end else begin
        assert (!u_dut.u_queue.i_alloc);
      end
      if (first && store) begin
        assert (u_dut.u_queue.i_alloc_layer == layer);
        assert (u_dut.u_queue.i_alloc_flags == packet_flags(seq));
      end

      // a drop pulses o_drop once for its layer in the next clock, and the count moves by one
      assert (drop == drop_expect_r);
      for (int l = 0; l < LAYERS; l++) begin
        assert (drop_count[l] == model_count_r[l]);
      end

      // the words of a stored packet are written once each, in order, into its own place,
      // and nothing of a dropped packet is written
      if (ram_write) begin
        assert (pending_r != '0);
        assert (u_dut.u_queue.u_ram.i_addr == expect_addr);
        assert (u_dut.u_queue.u_ram.i_wdata ==
                packet_word(written_r, pend_layer_r[0], 1'b0, pend_seq_r[0]));
        assert (u_dut.u_queue.i_wr_last == (written_r == LAST_WORD));
        assert (u_dut.u_queue.i_wr_layer == pend_layer_r[0]);
      end
      assert (pending_r <= 2'd2);

      // a whole stored packet is present on its layer, and leaves the pool in order
      for (int l = 0; l < LAYERS; l++) begin
        assert (head_valid[l] == (model_ready_r[l] != '0));
      end
      if (start_read || purge_any) begin
        assert (head_flags[i_read_layer] == packet_flags(expect_seq[i_read_layer]));
      end
    end
  end

`ifdef TS_FORMAL_WORDS
  // Every word read is the next word of the packet the reader takes, which covers the read
  // addresses and the RAM's contents. Each place the lists hold keeps the words written so far
  // of the packet its flags name, on the layer whose list holds it.
  localparam logic [SEQ_W-1:0] AHEAD = SEQ_W'(WORDS_AHEAD);

  logic read_check_r;
  logic [15:0] read_expect_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      read_check_r <= 1'b0;
    end else begin
      read_check_r <= read_issue;
    end
    read_expect_r <= packet_word(issued, {1'b0, read_layer}, 1'b0,
                                 expect_seq[read_layer] + AHEAD);
  end

  logic [LAYERS-1:0][PLACES-1:0] held_by;
  logic [PLACES-1:0] held;
  logic [PLACES-1:0][1:0] holder;
  logic [PLACES-1:0] filling;
  logic [PLACES-1:0] empty;

  always_comb begin
    for (int p = 0; p < PLACES; p++) begin
      held[p] = 1'b0;
      holder[p] = '0;
      for (int l = 0; l < LAYERS; l++) begin
        held_by[l][p] = (u_dut.u_queue.used_r[l] != '0 &&
                         u_dut.u_queue.head_r[l] == PLACE_W'(p)) ||
            (u_dut.u_queue.used_r[l] == 2'd2 && u_dut.u_queue.tail_r[l] == PLACE_W'(p));
        if (held_by[l][p]) begin
          held[p] = 1'b1;
          holder[p] = 2'(l);
        end
      end
      filling[p] = (pending_r != '0) && (pend_place_r[0] == PLACE_W'(p));
      empty[p] = (pending_r == 2'd2) && (pend_place_r[1] == PLACE_W'(p));
    end
  end

  always_comb begin
    if (rst_n) begin
      if (read_check_r) assert (u_dut.u_queue.rd_data == read_expect_r);
    end
    if (rst_n && CHECK_ALL) begin

      for (int l = 0; l < LAYERS; l++) begin
        if (u_dut.u_queue.used_r[l] != '0 && !u_dut.u_queue.head_moved_r[l]) begin
          assert (u_dut.u_queue.head_base_r[l] ==
                  ADDR_W'(u_dut.u_queue.head_r[l]) * ADDR_W'(PACKET_WORDS));
        end
      end
      if (reading) assert (!u_dut.u_queue.head_moved_r[read_layer]);
      assert ((held_by[0] & held_by[1]) == '0);
      for (int k = 0; k < 2; k++) begin
        if (pending_r > 2'(k)) begin
          assert (u_dut.u_queue.flags_r[pend_place_r[k]] == packet_flags(pend_seq_r[k]));
          assert (held[pend_place_r[k]] && holder[pend_place_r[k]] == 2'(pend_layer_r[k]));
        end
      end

      for (int p = 0; p < PLACES; p++) begin
        for (int w = 0; w < PACKET_WORDS; w++) begin
          if (held[p] && !empty[p] && (!filling[p] || 7'(w) < written_r)) begin
            assert (u_dut.u_queue.u_ram.g_array.mem_r[ADDR_W'(p * PACKET_WORDS + w)] ==
                    packet_word(7'(w), holder[p], 1'b0, u_dut.u_queue.flags_r[p][5:3]));
          end
        end
      end
    end
  end
`endif

`ifdef TS_FORMAL_GATE_MISS
  // Deliberately wrong: the queue's gate, its latch cut from the design, may also stay shut
  // while a stored packet is being written, so this build must fail. Both models are latches
  // open while the clock is low, so the gated clock gains no edge.
  logic gate_model;
  logic miss_model;

  always_latch begin
    if (!i_clk) begin
      gate_model = u_dut.u_queue_gate.u_cg.i_enable || u_dut.u_queue_gate.u_cg.i_test_enable;
      miss_model = i_gate_miss && pending_r != '0;
    end
  end

  always_comb begin
    assume (u_dut.u_queue_gate.u_cg.enable_latch == (gate_model && !miss_model));
  end
`endif

endmodule
