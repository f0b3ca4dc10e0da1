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
  zk_fft_addr_t output_mask_r;
  zk_fft_addr_t last_count_r;

  logic [FFT_LOG2_W-1:0] block_log2;
  logic [FFT_LOG2_W-1:0] residue_log2;
  zk_fft_addr_t span_mask;
  zk_fft_addr_t block_mask;
  zk_fft_addr_t residue_mask;
  zk_fft_addr_t output_mask;
  zk_fft_addr_t last_block;
  zk_fft_addr_t last_count;

  assign block_log2 = i_radix2 ? 4'd1 : i_span + 4'd2;
  assign residue_log2 = i_log2 - block_log2;
  assign span_mask = ~(ONES << i_span);
  assign block_mask = ~(ONES << block_log2);
  assign residue_mask = ~(ONES << residue_log2);
  assign output_mask = ~(ONES << (i_log2 - i_span));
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
      output_mask_r <= output_mask;
      last_count_r <= last_count;
    end
  end

  // point counter and block residue
  logic [FFT_ADDR_W-1:0] count_r;
  zk_fft_addr_t residue_r;
  zk_fft_addr_t count_nxt;
  zk_fft_addr_t residue_nxt;

  always_comb begin
    if (i_load) begin
      count_nxt   = '0;
      residue_nxt = i_prune ? (i_first & residue_mask) : '0;
    end else begin
      count_nxt   = count_r + zk_fft_addr_t'(1);
      residue_nxt = residue_r;
      if ((count_r & block_mask_r) == block_mask_r) begin
        residue_nxt = (residue_r + zk_fft_addr_t'(1)) & residue_mask_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load || i_step) begin
      count_r   <= count_nxt;
      residue_r <= residue_nxt;
    end
  end

  // address and kept flag of the next point
  zk_fft_log2_t log2_nxt;
  logic radix2_nxt;
  logic prune_nxt;
  logic [FFT_LOG2_W-1:0] residue_log2_nxt;
  zk_fft_addr_t span_mask_nxt;
  zk_fft_addr_t output_mask_nxt;
  zk_fft_addr_t last_count_nxt;
  zk_fft_addr_t group_nxt;
  logic [1:0] digit;
  zk_fft_addr_t output_residue;
  zk_fft_addr_t offset;

  assign log2_nxt = i_load ? i_log2 : log2_r;
  assign radix2_nxt = i_load ? i_radix2 : radix2_r;
  assign prune_nxt = i_load ? i_prune : prune_r;
  assign residue_log2_nxt = i_load ? residue_log2 : residue_log2_r;
  assign span_mask_nxt = i_load ? span_mask : span_mask_r;
  assign output_mask_nxt = i_load ? output_mask : output_mask_r;
  assign last_count_nxt = i_load ? last_count : last_count_r;

  assign group_nxt = (count_nxt >> 2) & span_mask_nxt;
  assign digit = radix2_nxt ? {1'b0, count_nxt[0]} : count_nxt[1:0];
  assign output_residue = residue_nxt | (zk_fft_addr_t'(digit) << residue_log2_nxt);
  assign offset = (output_residue - i_first) & output_mask_nxt;

  zk_fft_addr_t addr_r;
  logic keep_r;
  logic last_r;

  always_ff @(posedge i_clk) begin
    if (i_load || i_step) begin
      addr_r <= digit_reverse(output_residue, log2_nxt) | group_nxt;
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
  a_step_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_step && !i_load) |-> (count_r <= last_count_r));
`endif

endmodule
