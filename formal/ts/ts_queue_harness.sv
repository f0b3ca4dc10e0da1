module ts_queue_harness (
    input logic i_clk,

    // free choices of the writer, the reader and the datapath reset
    input logic i_dp_rst_n,
    input logic i_start_packet,
    input logic i_packet_layer,
    input logic i_write_word,
    input logic i_start_read,
    input logic i_read_layer,
    input logic i_read_word,
    input logic i_purge
);

  // reduced pool: two layers sharing three places of two words, each word naming its layer,
  // packet sequence number and word index
  localparam int LAYERS = 2;
  localparam int PLACES = 3;
  localparam int PACKET_WORDS = 2;
  localparam int SEQ_W = 4;
  localparam int WORD_INDEX_W = 1;
  localparam int WORD_W = 1 + SEQ_W + WORD_INDEX_W;
  localparam int COUNT_W = 2;

  logic [1:0] step = 2'd0;
  logic rst_n;
  logic dp_rst_n;

  always_ff @(posedge i_clk) begin
    if (step != 2'd3) step <= step + 2'd1;
  end

  assign rst_n = (step >= 2'd2);
  assign dp_rst_n = rst_n && i_dp_rst_n;

  logic alloc;
  logic full;
  logic wr_done;
  logic [LAYERS-1:0] head_valid;
  logic [LAYERS-1:0][1:0] head_flags;
  logic [LAYERS-1:0] purge;
  logic [LAYERS-1:0] rd_issue;
  logic [LAYERS-1:0][WORD_W-1:0] rd_data;
  logic [LAYERS-1:0] exempt;

  // writer, shaped like the input side of zk_ts: every word carries its layer and sequence number
  logic gen_active_r;
  logic gen_layer_r;
  logic [WORD_INDEX_W-1:0] gen_word_r;
  logic [SEQ_W-1:0] gen_seq_r;
  logic [SEQ_W-1:0] alloc_seq_r[LAYERS];
  logic pend_valid_r;
  logic pend_last_r;
  logic pend_layer_r;
  logic [WORD_W-1:0] pend_data_r;
  logic gen;

  // a new packet may take its place while the last word of the one before still waits
  assign alloc = dp_rst_n && i_start_packet && !gen_active_r && !full;
  assign gen   = dp_rst_n && gen_active_r && i_write_word && !pend_valid_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      gen_active_r <= 1'b0;
      gen_layer_r <= 1'b0;
      gen_word_r <= '0;
      gen_seq_r <= '0;
      alloc_seq_r[0] <= '0;
      alloc_seq_r[1] <= '0;
      pend_valid_r <= 1'b0;
      pend_last_r <= 1'b0;
      pend_layer_r <= 1'b0;
      pend_data_r <= '0;
    end else if (!dp_rst_n) begin
      gen_active_r <= 1'b0;
      pend_valid_r <= 1'b0;
    end else begin
      if (alloc) begin
        gen_active_r <= 1'b1;
        gen_layer_r <= i_packet_layer;
        gen_seq_r <= alloc_seq_r[i_packet_layer];
        gen_word_r <= '0;
        alloc_seq_r[i_packet_layer] <= alloc_seq_r[i_packet_layer] + 1'b1;
      end
      if (wr_done) begin
        pend_valid_r <= 1'b0;
      end
      if (gen) begin
        pend_valid_r <= 1'b1;
        pend_layer_r <= gen_layer_r;
        pend_data_r  <= {gen_layer_r, gen_seq_r, gen_word_r};
        pend_last_r  <= (gen_word_r == WORD_INDEX_W'(PACKET_WORDS - 1));
        gen_word_r   <= gen_word_r + 1'b1;
        if (gen_word_r == WORD_INDEX_W'(PACKET_WORDS - 1)) begin
          gen_active_r <= 1'b0;
        end
      end
    end
  end

  // reader, shaped like the sender: one layer's head at a time, and a packet once read from is
  // exempt from the datapath reset
  logic [LAYERS-1:0][SEQ_W-1:0] taken_seq;
  logic start_read;
  logic purge_any;
  logic read_issue;
  logic read_done;
  logic keep;
  logic read_layer;
  logic [WORD_INDEX_W-1:0] issued;
  logic [LAYERS-1:0][SEQ_W-1:0] expect_seq;
  logic check_r;
  logic [WORD_W-1:0] check_data_r;

  assign taken_seq[0] = alloc_seq_r[0];
  assign taken_seq[1] = alloc_seq_r[1];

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
      .i_started   (1'b1),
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
      .o_reading   (),
      .o_read_layer(read_layer),
      .o_issued    (issued),
      .o_expect_seq(expect_seq),
      .o_resync    (),
      .o_resync_seq()
  );

  // the word each read must return, one clock later
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      check_r <= 1'b0;
      check_data_r <= '0;
    end else begin
      check_r <= read_issue;
      check_data_r <= {read_layer, expect_seq[read_layer], issued};
    end
  end

  // places held, as the pool must report them
  logic [COUNT_W-1:0] model_used_r;
  logic [COUNT_W-1:0] model_ready_r[LAYERS];
  logic consumed;

  assign consumed = read_done || purge_any;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      model_used_r <= '0;
      model_ready_r[0] <= '0;
      model_ready_r[1] <= '0;
    end else if (!dp_rst_n) begin
      model_used_r <= COUNT_W'(keep && !read_done);
      for (int layer = 0; layer < LAYERS; layer++) begin
        model_ready_r[layer] <= COUNT_W'(exempt[layer] && !read_done);
      end
    end else begin
      model_used_r <= model_used_r + COUNT_W'(alloc) - COUNT_W'(consumed);
      for (int layer = 0; layer < LAYERS; layer++) begin
        model_ready_r[layer] <= model_ready_r[layer] +
            COUNT_W'(wr_done && pend_last_r && pend_layer_r == layer[0]) -
            COUNT_W'(rd_issue[layer] && read_done) - COUNT_W'(purge[layer]);
      end
    end
  end

  zk_ts_queue #(
      .LAYERS      (LAYERS),
      .PLACES      (PLACES),
      .PACKET_WORDS(PACKET_WORDS),
      .WORD_W      (WORD_W),
      .FLAG_W      (2)
  ) u_queue (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_dp_rst_n   (dp_rst_n),
      .i_test_mode  (1'b0),
      .i_alloc      (alloc),
      .i_alloc_layer({1'b0, i_packet_layer}),
      .i_alloc_flags(alloc_seq_r[i_packet_layer][1:0]),
      .o_full       (full),
      .i_wr_valid   (pend_valid_r && dp_rst_n),
      .i_wr_data    (pend_data_r),
      .i_wr_last    (pend_last_r),
      .i_wr_layer   ({1'b0, pend_layer_r}),
      .o_wr_done    (wr_done),
      .o_head_valid (head_valid),
      .o_head_flags (head_flags),
      .i_purge      (purge),
      .i_rd_issue   (rd_issue),
      .o_rd_data    (rd_data),
      .i_exempt     (exempt)
  );

  // every word read is the next word of the next packet written on its layer, so none is
  // lost, repeated or reordered within a layer
  always_comb begin
`ifndef TS_LISTS_ONLY
    if (rst_n && check_r) begin
      assert (rd_data[0] == check_data_r);
    end
`endif
    if (start_read) begin
      assert (head_flags[i_read_layer] == expect_seq[i_read_layer][1:0]);
    end
    if (rst_n) begin
      assert (head_valid[0] == (model_ready_r[0] != '0));
      assert (head_valid[1] == (model_ready_r[1] != '0));
      assert (full == (model_used_r == COUNT_W'(PLACES)));
    end
  end

endmodule
