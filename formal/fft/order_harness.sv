module order_harness
  import zk_fft_pkg::*;
(
    input logic i_clk,

    // free choice of the transform, the pass and the kept range
    input logic               i_large,
    input logic         [1:0] i_pass,
    input logic               i_prune,
    input zk_fft_addr_t       i_first,
    input zk_fft_addr_t       i_last_offset
);

  // transforms of 16 and 32 points
  localparam int POINTS_MAX = 32;

  logic [1:0] step = 2'd0;
  logic rst_n;
  logic load;

  always_ff @(posedge i_clk) begin
    if (step != 2'd3) step <= step + 2'd1;
  end

  assign rst_n = (step != 2'd0);
  assign load  = (step == 2'd1);

  // pass p of an m-point transform as the engine sets it up
  zk_fft_log2_t log2;
  logic radix2;
  logic [FFT_LOG2_W-1:0] span;
  logic valid_pass;

  assign log2 = i_large ? 4'd5 : 4'd4;
  assign radix2 = log2[0] && (i_pass == 2'(log2 >> 1));
  assign span = radix2 ? '0 : log2 - 4'd2 - 4'(2 * i_pass);
  assign valid_pass = (2 * i_pass + (radix2 ? 1 : 2) <= log2)
      && (i_first < zk_fft_addr_t'(1 << log2)) && i_last_offset[0]
      && (i_last_offset < zk_fft_addr_t'(1 << log2));

  always_comb begin
    if (load) assume (valid_pass);
  end

  // the pass as loaded
  zk_fft_log2_t log2_r;
  logic radix2_r;
  logic [FFT_LOG2_W-1:0] span_r;
  logic prune_r;
  zk_fft_addr_t first_r;
  zk_fft_addr_t last_offset_r;

  always_ff @(posedge i_clk) begin
    if (load) begin
      log2_r <= log2;
      radix2_r <= radix2;
      span_r <= span;
      prune_r <= i_prune;
      first_r <= i_first;
      last_offset_r <= i_last_offset;
    end
  end

  logic [FFT_ADDR_W-1:0] addr;
  logic [1:0] k;
  logic [FFT_JOINT_W-1:0] j;
  logic keep;
  logic last;
  zk_fft_addr_t count;

  // the engine holds the range for the whole transform
  zk_fft_order u_order (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_load       (load),
      .i_step       (!load),
      .i_log2       (log2),
      .i_radix2     (radix2),
      .i_span       (span),
      .i_prune      (i_prune),
      .i_first      (load ? i_first : first_r),
      .i_last_offset(load ? i_last_offset : last_offset_r),
      .o_addr       (addr),
      .o_k          (k),
      .o_j          (j),
      .o_keep       (keep),
      .o_last       (last),
      .o_count      (count)
  );

  // the order and the kept outputs as doc/fft.rst states them, with plain arithmetic
  int block_log2;
  int residue_bits;
  int output_bits;
  int blocks;
  int block;
  int residue;
  int digit;
  int output_residue;
  int expect_addr;
  bit expect_keep;
  bit expect_last;

  always_comb begin
    block_log2 = radix2_r ? 1 : 2 + int'(span_r);
    residue_bits = int'(log2_r) - block_log2;
    output_bits = residue_bits + (radix2_r ? 1 : 2);
    blocks = 1 << residue_bits;
    if (prune_r && int'(last_offset_r) + 1 < blocks) blocks = int'(last_offset_r) + 1;
    block = int'(count) >> block_log2;
    residue = prune_r ? ((int'(first_r) + block) & ((1 << residue_bits) - 1)) : block;
    digit = radix2_r ? int'(count[0]) : int'(count[1:0]);
    output_residue = residue + (digit << residue_bits);
    expect_addr = int'(digit_reverse(zk_fft_addr_t'(output_residue), log2_r)) +
        (radix2_r ? 0 : ((int'(count) >> 2) & ((1 << span_r) - 1)));
    expect_keep = !prune_r || (((output_residue - int'(first_r)) & ((1 << output_bits) - 1))
        <= int'(last_offset_r));
    expect_last = (int'(count) == (blocks << block_log2) - 1);
  end

  // every point of the pass, each address at most once, every address when not pruned
  logic [POINTS_MAX-1:0] visited_r;
  logic in_pass_r;

  always_ff @(posedge i_clk) begin
    if (load) begin
      visited_r <= '0;
      in_pass_r <= 1'b1;
    end else if (step >= 2'd2 && in_pass_r) begin
      visited_r[addr[4:0]] <= 1'b1;
      if (last) in_pass_r <= 1'b0;
    end
  end

  always_comb begin
    if (step >= 2'd2 && in_pass_r) begin
      assert (int'(addr) == expect_addr);
      assert (keep == expect_keep);
      assert (last == expect_last);
      assert (!visited_r[addr[4:0]]);
      assert (int'(addr) < (1 << log2_r));
      if (last && !prune_r)
        assert ((visited_r | (32'd1 << addr[4:0])) == ~(~32'd0 << (1 << log2_r)));
    end
  end

endmodule
