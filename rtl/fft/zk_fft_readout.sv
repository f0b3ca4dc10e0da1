module zk_fft_readout
  import zk_pkg::*;
  import zk_fft_pkg::*;
#(
    parameter bit SWAP = 1'b0
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_start,
    input  zk_fft_log2_t i_log2,
    input  zk_fft_addr_t i_bin,
    input  zk_carrier_t  i_index,
    input  zk_carrier_t  i_last_index,
    output logic         o_rd_en,
    output zk_fft_addr_t o_rd_addr,
    input  zk_fft_word_t i_rd_data,
    output logic         o_valid,
    input  logic         i_ready,
    output zk_cplx_t     o_data,
    output zk_carrier_t  o_index,
    output logic         o_first,
    output logic         o_last,
    output logic         o_done,
    output logic         o_busy
);

  localparam int DEPTH = 4;
  localparam int PTR_W = 2;
  localparam int LEVEL_W = 3;
  localparam logic [LEVEL_W-1:0] FULL_LEVEL = 3'd4;

  typedef struct packed {
    zk_fft_word_t word;
    zk_carrier_t  index;
    logic         first;
    logic         last;
  } entry_t;

  typedef struct packed {
    zk_carrier_t index;
    logic        first;
    logic        last;
  } meta_t;

  logic active_r;
  logic issuing_r;
  zk_fft_log2_t log2_r;
  zk_fft_addr_t mask_r;
  zk_fft_addr_t bin_r;
  zk_carrier_t index_r;
  zk_carrier_t last_index_r;
  logic first_r;
  logic rd_en_r;
  logic rd_valid_r;
  zk_fft_addr_t rd_addr_r;
  meta_t rd_meta_r;
  meta_t rd_valid_meta_r;
  entry_t fifo_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [LEVEL_W-1:0] level_r;
  logic push;
  logic pop;
  logic issue;
  logic issue_last;
  logic [LEVEL_W-1:0] committed;

  assign committed = level_r + LEVEL_W'(rd_en_r) + LEVEL_W'(rd_valid_r);
  assign issue = issuing_r && (committed < FULL_LEVEL);
  assign issue_last = issue && (index_r == last_index_r);
  assign push = rd_valid_r;
  assign pop = o_valid && i_ready;

  // control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      issuing_r <= 1'b0;
      rd_en_r <= 1'b0;
      rd_valid_r <= 1'b0;
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      level_r <= '0;
    end else if (i_start || active_r) begin
      if (i_start) begin
        active_r  <= 1'b1;
        issuing_r <= 1'b1;
      end else begin
        if (issue_last) begin
          issuing_r <= 1'b0;
        end
        if (o_done) begin
          active_r <= 1'b0;
        end
      end
      rd_en_r <= issue;
      rd_valid_r <= rd_en_r;
      if (push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      level_r <= level_r + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

  // element counters
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      log2_r <= i_log2;
      mask_r <= ~({FFT_ADDR_W{1'b1}} << i_log2);
      bin_r <= i_bin & ~({FFT_ADDR_W{1'b1}} << i_log2);
      index_r <= i_index;
      last_index_r <= i_last_index;
      first_r <= 1'b1;
    end else if (issue) begin
      bin_r   <= (bin_r + zk_fft_addr_t'(1)) & mask_r;
      index_r <= index_r + zk_carrier_t'(1);
      first_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      rd_addr_r <= digit_reverse(bin_r, log2_r);
      rd_meta_r <= '{index: index_r, first: first_r, last: issue_last};
    end
    if (rd_en_r) begin
      rd_valid_meta_r <= rd_meta_r;
    end
  end

  // output queue
  always_ff @(posedge i_clk) begin
    if (push) begin
      fifo_r[wr_ptr_r] <= '{
          word: i_rd_data,
          index: rd_valid_meta_r.index,
          first: rd_valid_meta_r.first,
          last: rd_valid_meta_r.last
      };
    end
  end

  entry_t head;
  assign head = fifo_r[rd_ptr_r];

  assign o_rd_en = rd_en_r;
  assign o_rd_addr = rd_addr_r;
  assign o_valid = active_r && (level_r != '0);
  assign o_data.re = SWAP ? head.word.im : head.word.re;
  assign o_data.im = SWAP ? head.word.re : head.word.im;
  assign o_index = head.index;
  assign o_first = head.first;
  assign o_last = head.last;
  assign o_done = pop && head.last;
  assign o_busy = active_r;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !active_r);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> (level_r < FULL_LEVEL) || pop);
  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_ready) |=> (o_valid && ($stable(
      o_data
  )) && $stable(
      o_index
  )));
  a_done_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> (level_r == 3'd1) && !issuing_r
      && !rd_en_r && !rd_valid_r);
`endif

endmodule
