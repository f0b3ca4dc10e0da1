module ts_queue_harness (
    input logic i_clk,

    // free choices of the writer, the reader and the datapath reset
    input logic i_dp_rst_n,
    input logic i_start_packet,
    input logic i_write_word,
    input logic i_start_read,
    input logic i_read_word,
    input logic i_purge
);

  // reduced queue: two packets of two words
  localparam int PACKETS = 2;
  localparam int PACKET_WORDS = 2;
  localparam int SEQ_W = 4;
  localparam int WORD_INDEX_W = 4;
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
  logic head_valid;
  logic head_frame_start;
  logic head_error;
  logic purge;
  logic rd_issue;
  logic [15:0] rd_data;
  logic exempt;

  // writer, shaped like the input side of zk_ts: every word carries its packet's sequence number
  logic gen_active_r;
  logic [WORD_INDEX_W-1:0] gen_word_r;
  logic [SEQ_W-1:0] gen_seq_r;
  logic [SEQ_W-1:0] alloc_seq_r;
  logic pend_valid_r;
  logic pend_last_r;
  logic [15:0] pend_data_r;
  logic gen;

  assign alloc = dp_rst_n && i_start_packet && !gen_active_r && !full;
  assign gen   = dp_rst_n && gen_active_r && i_write_word && !pend_valid_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      gen_active_r <= 1'b0;
      gen_word_r <= '0;
      gen_seq_r <= '0;
      alloc_seq_r <= '0;
      pend_valid_r <= 1'b0;
      pend_last_r <= 1'b0;
      pend_data_r <= '0;
    end else if (!dp_rst_n) begin
      gen_active_r <= 1'b0;
      pend_valid_r <= 1'b0;
    end else begin
      if (alloc) begin
        gen_active_r <= 1'b1;
        gen_seq_r <= alloc_seq_r;
        gen_word_r <= '0;
        alloc_seq_r <= alloc_seq_r + 1'b1;
      end
      if (wr_done) begin
        pend_valid_r <= 1'b0;
      end
      if (gen) begin
        pend_valid_r <= 1'b1;
        pend_data_r  <= {4'h0, gen_seq_r, 4'h0, gen_word_r};
        pend_last_r  <= (gen_word_r == WORD_INDEX_W'(PACKET_WORDS - 1));
        gen_word_r   <= gen_word_r + 1'b1;
        if (gen_word_r == WORD_INDEX_W'(PACKET_WORDS - 1)) begin
          gen_active_r <= 1'b0;
        end
      end
    end
  end

  // reader, shaped like the sender: a packet once read from is exempt from the datapath reset
  logic reading_r;
  logic [WORD_INDEX_W-1:0] issued_r;
  logic [SEQ_W-1:0] expect_seq_r;
  logic [SEQ_W-1:0] expect_next;
  logic check_r;
  logic [15:0] check_data_r;
  logic resync_r;
  logic [SEQ_W-1:0] resync_seq_r;
  logic start_read;
  logic read_done;

  assign exempt = reading_r && (issued_r != '0);
  assign start_read = dp_rst_n && !reading_r && head_valid && i_start_read;
  assign purge = dp_rst_n && !reading_r && head_valid && i_purge && !i_start_read;
  assign rd_issue = reading_r && i_read_word && (dp_rst_n || exempt);
  assign read_done = rd_issue && (issued_r == WORD_INDEX_W'(PACKET_WORDS - 1));
  assign expect_next = resync_r ? resync_seq_r : expect_seq_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      reading_r <= 1'b0;
      issued_r <= '0;
      expect_seq_r <= '0;
      check_r <= 1'b0;
      check_data_r <= '0;
      resync_r <= 1'b0;
      resync_seq_r <= '0;
    end else begin
      check_r <= rd_issue;
      check_data_r <= {4'h0, expect_seq_r, 4'h0, issued_r};
      if (start_read) begin
        reading_r <= 1'b1;
        issued_r  <= '0;
      end
      if (rd_issue) begin
        issued_r <= issued_r + 1'b1;
      end
      if (read_done || purge) begin
        reading_r <= 1'b0;
        expect_seq_r <= expect_next;
        resync_r <= 1'b0;
      end

      // everything not yet read from is discarded, later packets are numbered on
      if (!dp_rst_n) begin
        if (!exempt || read_done) begin
          reading_r <= 1'b0;
          expect_seq_r <= alloc_seq_r;
          resync_r <= 1'b0;
        end else begin
          resync_r <= 1'b1;
          resync_seq_r <= alloc_seq_r;
        end
      end else if (resync_r && !reading_r) begin
        expect_seq_r <= resync_seq_r;
        resync_r <= 1'b0;
      end
    end
  end

  // packets held, as the queue must report them
  logic [COUNT_W-1:0] model_used_r;
  logic [COUNT_W-1:0] model_ready_r;
  logic consumed;

  assign consumed = read_done || purge;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      model_used_r  <= '0;
      model_ready_r <= '0;
    end else if (!dp_rst_n) begin
      model_used_r  <= (exempt && !read_done) ? 2'd1 : 2'd0;
      model_ready_r <= (exempt && !read_done) ? 2'd1 : 2'd0;
    end else begin
      model_used_r  <= model_used_r + COUNT_W'(alloc) - COUNT_W'(consumed);
      model_ready_r <= model_ready_r + COUNT_W'(wr_done && pend_last_r) - COUNT_W'(consumed);
    end
  end

  zk_ts_queue #(
      .PACKETS     (PACKETS),
      .PACKET_WORDS(PACKET_WORDS)
  ) u_queue (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_dp_rst_n         (dp_rst_n),
      .i_alloc            (alloc),
      .i_alloc_frame_start(alloc_seq_r[0]),
      .i_alloc_error      (alloc_seq_r[1]),
      .o_full             (full),
      .i_wr_valid         (pend_valid_r && dp_rst_n),
      .i_wr_data          (pend_data_r),
      .i_wr_last          (pend_last_r),
      .o_wr_done          (wr_done),
      .o_head_valid       (head_valid),
      .o_head_frame_start (head_frame_start),
      .o_head_error       (head_error),
      .i_purge            (purge),
      .i_rd_issue         (rd_issue),
      .o_rd_data          (rd_data),
      .i_exempt           (exempt)
  );

  // every word read is the next word of the next packet written, so none is lost or repeated
  always_comb begin
    if (rst_n && check_r) begin
      assert (rd_data == check_data_r);
    end
    if (start_read) begin
      assert (head_frame_start == expect_seq_r[0]);
      assert (head_error == expect_seq_r[1]);
    end
    if (rst_n) begin
      assert (head_valid == (model_ready_r != '0));
      assert (full == (model_used_r == COUNT_W'(PACKETS)));
    end
  end

endmodule
