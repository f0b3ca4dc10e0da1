module zk_fft_order
  import zk_fft_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_load,
    input  logic                           i_step,
    input  zk_fft_log2_t                   i_log2,
    input  logic                           i_radix2,
    input  logic         [ FFT_LOG2_W-1:0] i_span,
    input  logic                           i_prune,
    input  zk_fft_addr_t                   i_first,
    input  zk_fft_addr_t                   i_last_offset,
    output zk_fft_addr_t                   o_addr,
    output logic         [            1:0] o_k,
    output logic         [FFT_JOINT_W-1:0] o_j,
    output logic                           o_keep,
    output logic                           o_last,
    output zk_fft_addr_t                   o_count
);

  localparam zk_fft_addr_t ONES = '1;

  // pass constants
  zk_fft_log2_t log2_r;
  logic radix2_r;
  logic prune_r;
  zk_fft_addr_t span_mask_r;
  zk_fft_addr_t block_mask_r;
  logic [FFT_LOG2_W-1:0] residue_log2_r;
  zk_fft_addr_t residue_mask_r;
  logic [1:0] first_digit_r;
  zk_fft_addr_t last_count_r;

  logic [FFT_LOG2_W-1:0] block_log2;
  logic [FFT_LOG2_W-1:0] residue_log2;
  zk_fft_addr_t span_mask;
  zk_fft_addr_t block_mask;
  zk_fft_addr_t residue_mask;
  logic [1:0] first_digit;
  zk_fft_addr_t last_block;
  zk_fft_addr_t last_count;

  assign block_log2 = i_radix2 ? 4'd1 : i_span + 4'd2;
  assign residue_log2 = i_log2 - block_log2;
  assign span_mask = ~(ONES << i_span);
  assign block_mask = ~(ONES << block_log2);
  assign residue_mask = ~(ONES << residue_log2);
  assign first_digit = 2'(i_first >> residue_log2);
  assign last_block = (i_prune && (i_last_offset < residue_mask)) ? i_last_offset : residue_mask;
  assign last_count = (last_block << block_log2) | block_mask;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      log2_r <= i_log2;
      radix2_r <= i_radix2;
      prune_r <= i_prune;
      span_mask_r <= span_mask;
      block_mask_r <= block_mask;
      residue_log2_r <= residue_log2;
      residue_mask_r <= residue_mask;
      first_digit_r <= first_digit;
      last_count_r <= last_count;
    end
  end

  // point counter, block and block residue
  logic [FFT_ADDR_W-1:0] count_r;
  zk_fft_addr_t block_r;
  zk_fft_addr_t residue_r;
  logic wrapped_r;
  zk_fft_addr_t count_nxt;
  zk_fft_addr_t block_nxt;
  zk_fft_addr_t residue_nxt;
  logic wrapped_nxt;
  logic block_end;

  assign block_end = (count_r & block_mask_r) == block_mask_r;

  always_comb begin
    if (i_load) begin
      count_nxt   = '0;
      block_nxt   = '0;
      residue_nxt = i_prune ? (i_first & residue_mask) : '0;
      wrapped_nxt = 1'b0;
    end else begin
      count_nxt   = count_r + zk_fft_addr_t'(1);
      block_nxt   = block_r;
      residue_nxt = residue_r;
      wrapped_nxt = wrapped_r;
      if (block_end) begin
        block_nxt   = block_r + zk_fft_addr_t'(1);
        residue_nxt = (residue_r + zk_fft_addr_t'(1)) & residue_mask_r;
        wrapped_nxt = wrapped_r || (residue_r == residue_mask_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load || i_step) begin
      count_r   <= count_nxt;
      block_r   <= block_nxt;
      residue_r <= residue_nxt;
      wrapped_r <= wrapped_nxt;
    end
  end

  // address and kept flag of the next point
  zk_fft_log2_t log2_nxt;
  logic radix2_nxt;
  logic prune_nxt;
  logic [FFT_LOG2_W-1:0] residue_log2_nxt;
  zk_fft_addr_t span_mask_nxt;
  logic [1:0] first_digit_nxt;
  zk_fft_addr_t last_count_nxt;
  zk_fft_addr_t group_nxt;
  logic [1:0] digit;
  logic [1:0] offset_digit;
  zk_fft_addr_t offset;

  assign log2_nxt = i_load ? i_log2 : log2_r;
  assign radix2_nxt = i_load ? i_radix2 : radix2_r;
  assign prune_nxt = i_load ? i_prune : prune_r;
  assign residue_log2_nxt = i_load ? residue_log2 : residue_log2_r;
  assign span_mask_nxt = i_load ? span_mask : span_mask_r;
  assign first_digit_nxt = i_load ? first_digit : first_digit_r;
  assign last_count_nxt = i_load ? last_count : last_count_r;

  assign group_nxt = (count_nxt >> 2) & span_mask_nxt;
  assign digit = radix2_nxt ? {1'b0, count_nxt[0]} : count_nxt[1:0];

  // Distance of the output's residue above the first kept bin. Block b holds residue
  // (F + b) mod 2**rb, so the distance is b plus a whole number of 2**rb, and no adder on
  // the address is needed.
  always_comb begin
    offset_digit = digit - first_digit_nxt - 2'(wrapped_nxt);
    if (radix2_nxt) begin
      offset_digit[1] = 1'b0;
    end
  end
  assign offset = block_nxt | (zk_fft_addr_t'(offset_digit) << residue_log2_nxt);

  zk_fft_addr_t addr_r;
  logic keep_r;
  logic last_r;

  always_ff @(posedge i_clk) begin
    if (i_load || i_step) begin
      addr_r <= digit_reverse(
          residue_nxt | (zk_fft_addr_t'(digit) << residue_log2_nxt), log2_nxt
      ) | group_nxt;
      keep_r <= !prune_nxt || (offset <= i_last_offset);
      last_r <= count_nxt == last_count_nxt;
    end
  end

  assign o_addr  = addr_r;
  assign o_k     = count_r[1:0];
  assign o_j     = FFT_JOINT_W'(zk_fft_addr_t'(count_r >> 2) & span_mask_r);
  assign o_keep  = keep_r;
  assign o_last  = last_r;
  assign o_count = count_r;

`ifndef SYNTHESIS
  // the butterfly takes its points in groups of four
  a_whole_groups :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |=> (last_count_r[1:0] == 2'b11));
  a_block_below_residues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_step && !i_load) |-> (block_r <= residue_mask_r));
  a_step_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_step && !i_load) |-> (count_r <= last_count_r));
`endif

endmodule
