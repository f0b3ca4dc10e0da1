module ts_pool_reader #(
    parameter  int PACKET_WORDS = 94,
    parameter  int SEQ_W        = 3,
    localparam int LAYERS       = 2,
    localparam int WORD_INDEX_W = $clog2(PACKET_WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,

    // free choices
    input logic i_start_read,
    input logic i_read_layer,
    input logic i_read_word,
    input logic i_purge,
    input logic i_started,

    input logic [LAYERS-1:0]            i_head_valid,
    input logic [LAYERS-1:0][SEQ_W-1:0] i_taken_seq,

    // queue side
    output logic [LAYERS-1:0] o_rd_issue,
    output logic [LAYERS-1:0] o_purge,
    output logic [LAYERS-1:0] o_exempt,

    // state and events for the checks
    output logic                           o_start_read,
    output logic                           o_purge_any,
    output logic                           o_read_issue,
    output logic                           o_read_done,
    output logic                           o_keep,
    output logic                           o_reading,
    output logic                           o_read_layer,
    output logic [      WORD_INDEX_W-1:0]  o_issued,
    output logic [LAYERS-1:0][SEQ_W-1:0]   o_expect_seq,
    output logic                           o_resync,
    output logic [             SEQ_W-1:0]  o_resync_seq
);

  localparam logic [WORD_INDEX_W-1:0] LAST_WORD = WORD_INDEX_W'(PACKET_WORDS - 1);

  // Reads or discards one layer's head at a time, as the sender takes the queues. A packet read
  // from is exempt from the datapath reset once i_started has been high during its reading,
  // as a packet is once its first byte is on the port. Each layer expects its packets in the
  // order they were taken, numbered from the count given in i_taken_seq.
  logic reading_r;
  logic started_r;
  logic read_layer_r;
  logic [WORD_INDEX_W-1:0] issued_r;
  logic [SEQ_W-1:0] expect_seq_r[LAYERS];
  logic resync_r;
  logic [SEQ_W-1:0] resync_seq_r;
  logic keep;
  logic start_read;
  logic purge_any;
  logic read_issue;
  logic read_done;

  assign keep = reading_r && (issued_r != '0) && (started_r || i_started);
  assign start_read = i_dp_rst_n && !reading_r && i_head_valid[i_read_layer] && i_start_read;
  assign purge_any = i_dp_rst_n && !reading_r && i_head_valid[i_read_layer] && i_purge &&
      !i_start_read;
  assign read_issue = reading_r && i_read_word && (i_dp_rst_n || keep);
  assign read_done = read_issue && (issued_r == LAST_WORD);

  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      o_purge[layer] = purge_any && (i_read_layer == layer[0]);
      o_rd_issue[layer] = read_issue && (read_layer_r == layer[0]);
      o_exempt[layer] = keep && (read_layer_r == layer[0]);
      o_expect_seq[layer] = expect_seq_r[layer];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reading_r <= 1'b0;
      started_r <= 1'b0;
      read_layer_r <= 1'b0;
      issued_r <= '0;
      expect_seq_r[0] <= '0;
      expect_seq_r[1] <= '0;
      resync_r <= 1'b0;
      resync_seq_r <= '0;
    end else begin
      if (reading_r && i_started) begin
        started_r <= 1'b1;
      end
      if (start_read) begin
        reading_r <= 1'b1;
        started_r <= 1'b0;
        read_layer_r <= i_read_layer;
        issued_r <= '0;
      end
      if (read_issue) begin
        issued_r <= issued_r + 1'b1;
      end
      if (read_done) begin
        reading_r <= 1'b0;
        expect_seq_r[read_layer_r] <= resync_r ? resync_seq_r : expect_seq_r[read_layer_r] + 1'b1;
        resync_r <= 1'b0;
      end
      if (purge_any) begin
        expect_seq_r[i_read_layer] <= expect_seq_r[i_read_layer] + 1'b1;
      end

      // everything not yet read from is discarded, later packets are numbered on
      if (!i_dp_rst_n) begin
        expect_seq_r[0] <= i_taken_seq[0];
        expect_seq_r[1] <= i_taken_seq[1];
        if (!keep || read_done) begin
          reading_r <= 1'b0;
          resync_r  <= 1'b0;
        end else begin
          expect_seq_r[read_layer_r] <= expect_seq_r[read_layer_r];
          resync_r <= 1'b1;
          resync_seq_r <= i_taken_seq[read_layer_r];
        end
      end
    end
  end

  assign o_start_read = start_read;
  assign o_purge_any = purge_any;
  assign o_read_issue = read_issue;
  assign o_read_done = read_done;
  assign o_keep = keep;
  assign o_reading = reading_r;
  assign o_read_layer = read_layer_r;
  assign o_issued = issued_r;
  assign o_resync = resync_r;
  assign o_resync_seq = resync_seq_r;

endmodule
