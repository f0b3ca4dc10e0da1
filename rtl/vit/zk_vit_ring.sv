module zk_vit_ring
  import zk_pkg::*;
  import zk_vit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_restart,

    // input side
    input  logic         i_write,
    input  zk_llr_pair_t i_write_data,
    input  logic         i_write_frame_start,
    input  zk_epoch_t    i_write_epoch,
    input  zk_frame_t    i_write_frame,
    output logic         o_full,

    // block side
    output logic          o_eligible,
    output logic          o_first,
    input  logic          i_launch,
    output zk_vit_block_t o_launch_block,
    input  logic          i_consume,
    input  logic          i_read,
    input  zk_vit_step_t  i_read_step,
    output zk_llr_pair_t  o_read_data
);

  localparam logic [VIT_COUNT_W-1:0] BLOCK_STEPS = VIT_COUNT_W'(VIT_BLOCK_STEPS);
  localparam logic [VIT_COUNT_W-1:0] FIRST_BLOCK_STEPS = VIT_COUNT_W'(VIT_BLOCK_STEPS - VIT_WARMUP_STEPS);
  localparam logic [VIT_COUNT_W-1:0] RELEASE_STEPS = VIT_COUNT_W'(VIT_DECODED_STEPS);
  localparam logic [VIT_COUNT_W-1:0] FIRST_RELEASE_STEPS = VIT_COUNT_W'(VIT_DECODED_STEPS - VIT_WARMUP_STEPS);
  localparam logic [VIT_COUNT_W-1:0] RING_STEPS = VIT_COUNT_W'(VIT_RING_STEPS);
  localparam logic [VIT_RING_ADDR_W-1:0] WARMUP = VIT_RING_ADDR_W'(VIT_WARMUP_STEPS);
  localparam logic [VIT_RING_ADDR_W-1:0] DECODED = VIT_RING_ADDR_W'(VIT_DECODED_STEPS);

  logic      [VIT_RING_ADDR_W-1:0] head_r;
  logic      [VIT_RING_ADDR_W-1:0] decode_r;
  logic      [    VIT_COUNT_W-1:0] count_r;
  logic                            first_r;
  logic                            epoch_set_r;
  zk_epoch_t                       epoch_r;
  zk_frame_t                       frame_r;
  logic                            mark_pending_r;
  logic      [VIT_RING_ADDR_W-1:0] mark_addr_r;
  zk_epoch_t                       mark_epoch_r;
  zk_frame_t                       mark_frame_r;

  logic      [VIT_RING_ADDR_W-1:0] mark_offset;
  logic                            mark_in_block;
  logic      [    VIT_COUNT_W-1:0] count_nxt;
  logic      [VIT_RING_ADDR_W-1:0] ram_addr;

  assign o_full = (count_r == RING_STEPS);
  assign o_first = first_r;
  assign o_eligible = first_r ? (count_r >= FIRST_BLOCK_STEPS) : (count_r >= BLOCK_STEPS);

  // frame start inside the decoded part of the next block
  assign mark_offset = mark_addr_r - decode_r;
  assign mark_in_block = mark_pending_r && (mark_offset < DECODED);

  always_comb begin
    o_launch_block.layer      = LAYER_A;
    o_launch_block.mark_valid = mark_in_block;
    o_launch_block.mark_byte  = mark_offset[3+:VIT_BYTE_IDX_W];
    o_launch_block.mark_epoch = mark_epoch_r;
    o_launch_block.mark_frame = mark_frame_r;
    o_launch_block.epoch      = epoch_r;
    o_launch_block.frame      = frame_r;
  end

  // occupancy
  always_comb begin
    count_nxt = count_r;
    if (i_write) begin
      count_nxt = count_nxt + 1'b1;
    end
    if (i_consume) begin
      count_nxt = count_nxt - (first_r ? FIRST_RELEASE_STEPS : RELEASE_STEPS);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      head_r   <= '0;
      decode_r <= '0;
      count_r  <= '0;
      first_r  <= 1'b1;
    end else if (i_write || i_consume) begin
      count_r <= count_nxt;
      if (i_write) begin
        head_r <= head_r + 1'b1;
      end
      if (i_consume) begin
        decode_r <= decode_r + DECODED;
        first_r  <= 1'b0;
      end
    end
  end

  // layer epoch and pending frame start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      epoch_set_r    <= 1'b0;
      mark_pending_r <= 1'b0;
    end else begin
      if (i_write && !epoch_set_r) begin
        epoch_set_r <= 1'b1;
      end
      if (i_write && i_write_frame_start) begin
        mark_pending_r <= 1'b1;
      end else if (i_launch && mark_in_block) begin
        mark_pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_write && !epoch_set_r) begin
      epoch_r <= i_write_epoch;
      frame_r <= i_write_frame;
    end else if (i_launch && mark_in_block) begin
      epoch_r <= mark_epoch_r;
      frame_r <= mark_frame_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_write && i_write_frame_start) begin
      mark_addr_r  <= head_r;
      mark_epoch_r <= i_write_epoch;
      mark_frame_r <= i_write_frame;
    end
  end

  // ring
  assign ram_addr = i_write ? head_r : decode_r - WARMUP + VIT_RING_ADDR_W'(i_read_step);

  zk_spram #(
      .DEPTH(VIT_RING_STEPS),
      .WIDTH($bits(zk_llr_pair_t))
  ) u_ring (
      .i_clk  (i_clk),
      .i_ce   (i_rst_n && (i_write || i_read)),
      .i_we   (i_write),
      .i_addr (ram_addr),
      .i_wdata(i_write_data),
      .o_rdata(o_read_data),
      .i_sleep(1'b0)
  );

`ifndef SYNTHESIS
  a_no_write_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> !o_full);
  a_one_port_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_write && i_read));
  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= RING_STEPS);
  a_launch_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_launch |-> o_eligible);
  a_consume_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_consume |-> (count_r >= (first_r ? FIRST_BLOCK_STEPS : BLOCK_STEPS)));
  a_one_frame_start_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_write && i_write_frame_start) |-> !mark_pending_r);
`endif

endmodule
