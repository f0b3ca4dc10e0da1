module zk_ts_queue #(
    parameter  int PACKETS      = 64,
    parameter  int PACKET_WORDS = 94,
    localparam int WORD_W       = 16,
    localparam int WORDS        = PACKETS * PACKET_WORDS,
    localparam int ADDR_W       = $clog2(WORDS),
    localparam int INDEX_W      = $clog2(PACKETS),
    localparam int COUNT_W      = $clog2(PACKETS + 1),
    localparam int PWORD_W      = $clog2(PACKET_WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,

    // allocation at a packet's first byte
    input  logic i_alloc,
    input  logic i_alloc_frame_start,
    input  logic i_alloc_error,
    output logic o_full,

    // word writes, second to the reads
    input  logic              i_wr_valid,
    input  logic [WORD_W-1:0] i_wr_data,
    input  logic              i_wr_last,
    output logic              o_wr_done,

    // head packet
    output logic o_head_valid,
    output logic o_head_frame_start,
    output logic o_head_error,
    input  logic i_purge,

    // reads of the head packet, in order
    input  logic              i_rd_issue,
    output logic [WORD_W-1:0] o_rd_data,
    input  logic              i_exempt
);

  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(WORDS - 1);
  localparam logic [ADDR_W:0] WORDS_WIDE = (ADDR_W + 1)'(WORDS);
  localparam logic [ADDR_W:0] PACKET_WORDS_WIDE = (ADDR_W + 1)'(PACKET_WORDS);
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(PACKETS - 1);
  localparam logic [PWORD_W-1:0] LAST_WORD = PWORD_W'(PACKET_WORDS - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(PACKETS);

  logic dp_rst_n;
  assign dp_rst_n = i_rst_n && i_dp_rst_n;

  logic [ADDR_W-1:0] wr_addr_r;
  logic [ADDR_W-1:0] wr_addr_nxt;
  logic [INDEX_W-1:0] wr_index_r;
  logic [INDEX_W-1:0] wr_index_nxt;
  logic [ADDR_W-1:0] head_addr_r;
  logic [ADDR_W-1:0] head_addr_nxt;
  logic [INDEX_W-1:0] head_index_r;
  logic [INDEX_W-1:0] head_index_nxt;
  logic [ADDR_W-1:0] rd_addr_r;
  logic [ADDR_W-1:0] rd_addr_nxt;
  logic [PWORD_W-1:0] rd_word_r;
  logic [PWORD_W-1:0] rd_word_nxt;
  logic [COUNT_W-1:0] used_r;
  logic [COUNT_W-1:0] used_nxt;
  logic [COUNT_W-1:0] ready_r;
  logic [COUNT_W-1:0] ready_nxt;
  logic pointer_en;

  logic meta_frame_start_r[PACKETS];
  logic meta_error_r[PACKETS];

  logic wr_do;
  logic rd_done;
  logic head_pop;
  logic [ADDR_W-1:0] head_end;
  logic [ADDR_W-1:0] wr_addr_inc;
  logic [ADDR_W-1:0] rd_addr_inc;

  function automatic logic [ADDR_W-1:0] wrap_inc(input logic [ADDR_W-1:0] addr);
    return (addr == LAST_ADDR) ? '0 : addr + 1'b1;
  endfunction

  function automatic logic [INDEX_W-1:0] index_inc(input logic [INDEX_W-1:0] index);
    return (index == LAST_INDEX) ? '0 : index + 1'b1;
  endfunction

  // address after the head packet
  always_comb begin
    logic [ADDR_W:0] sum;
    sum = {1'b0, head_addr_r} + PACKET_WORDS_WIDE;
    if (sum >= WORDS_WIDE) begin
      head_end = ADDR_W'(sum - WORDS_WIDE);
    end else begin
      head_end = ADDR_W'(sum);
    end
  end

  // reads have the port first
  assign wr_do = i_wr_valid && !i_rd_issue && dp_rst_n;
  assign o_wr_done = wr_do;
  assign rd_done = i_rd_issue && (rd_word_r == LAST_WORD);
  assign head_pop = rd_done || i_purge;
  assign wr_addr_inc = wrap_inc(wr_addr_r);
  assign rd_addr_inc = wrap_inc(rd_addr_r);

  assign o_full = (used_r == FULL_COUNT);
  assign o_head_valid = (ready_r != '0);
  assign o_head_frame_start = meta_frame_start_r[head_index_r];
  assign o_head_error = meta_error_r[head_index_r];

  // pointers and counts
  always_comb begin
    wr_addr_nxt = wr_addr_r;
    wr_index_nxt = wr_index_r;
    head_addr_nxt = head_addr_r;
    head_index_nxt = head_index_r;
    rd_addr_nxt = rd_addr_r;
    rd_word_nxt = rd_word_r;
    used_nxt = used_r;
    ready_nxt = ready_r;

    if (i_rd_issue) begin
      rd_addr_nxt = rd_addr_inc;
      rd_word_nxt = rd_done ? '0 : rd_word_r + 1'b1;
    end
    if (rd_done) begin
      head_addr_nxt = rd_addr_inc;
    end
    if (i_purge) begin
      head_addr_nxt = head_end;
      rd_addr_nxt   = head_end;
    end
    if (head_pop) begin
      head_index_nxt = index_inc(head_index_r);
    end

    if (wr_do) begin
      wr_addr_nxt = wr_addr_inc;
    end
    if (i_alloc) begin
      wr_index_nxt = index_inc(wr_index_r);
    end

    used_nxt  = used_r + COUNT_W'(i_alloc) - COUNT_W'(head_pop);
    ready_nxt = ready_r + COUNT_W'(wr_do && i_wr_last) - COUNT_W'(head_pop);

    // the packet in flight outlives a datapath reset, nothing else does
    if (!i_dp_rst_n) begin
      if (i_exempt) begin
        wr_addr_nxt = head_end;
        wr_index_nxt = index_inc(head_index_r);
        used_nxt = rd_done ? '0 : COUNT_W'(1);
        ready_nxt = rd_done ? '0 : COUNT_W'(1);
      end else begin
        wr_addr_nxt = '0;
        wr_index_nxt = '0;
        head_addr_nxt = '0;
        head_index_nxt = '0;
        rd_addr_nxt = '0;
        rd_word_nxt = '0;
        used_nxt = '0;
        ready_nxt = '0;
      end
    end
  end

  assign pointer_en = i_rd_issue || i_purge || wr_do || i_alloc || !i_dp_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_addr_r <= '0;
      wr_index_r <= '0;
      head_addr_r <= '0;
      head_index_r <= '0;
      rd_addr_r <= '0;
      rd_word_r <= '0;
      used_r <= '0;
      ready_r <= '0;
    end else if (pointer_en) begin
      wr_addr_r <= wr_addr_nxt;
      wr_index_r <= wr_index_nxt;
      head_addr_r <= head_addr_nxt;
      head_index_r <= head_index_nxt;
      rd_addr_r <= rd_addr_nxt;
      rd_word_r <= rd_word_nxt;
      used_r <= used_nxt;
      ready_r <= ready_nxt;
    end
  end

  // packet flags
  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      meta_frame_start_r[wr_index_r] <= i_alloc_frame_start;
      meta_error_r[wr_index_r] <= i_alloc_error;
    end
  end

  zk_spram #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_ce   ((i_rd_issue || wr_do) && i_rst_n),
      .i_we   (wr_do),
      .i_addr (i_rd_issue ? rd_addr_r : wr_addr_r),
      .i_wdata(i_wr_data),
      .o_rdata(o_rd_data),
      .i_sleep(1'b0)
  );

`ifndef SYNTHESIS
  a_used_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= FULL_COUNT);
  a_ready_in_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r <= used_r);
  a_no_alloc_full :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) i_alloc |-> !o_full);
  a_read_needs_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_issue |-> o_head_valid);
  a_purge_whole :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      i_purge |-> (o_head_valid && rd_word_r == '0 && !i_rd_issue));
  a_read_at_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_issue && rd_word_r == '0) |-> (rd_addr_r == head_addr_r));
  a_write_into_allocated :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) wr_do |-> (ready_r < used_r));
`endif

endmodule
