module zk_vit_ring
  import zk_pkg::*;
  import zk_vit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,
    input logic i_restart,

    // input side, i_end ends the stream before the step written with it, if any
    input  logic         i_write,
    input  logic         i_end,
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
    output logic          o_handover,
    input  logic          i_read,
    input  zk_vit_step_t  i_read_step,
    output zk_llr_pair_t  o_read_data
);

  localparam logic [VIT_COUNT_W-1:0] WARMUP_STEPS = VIT_COUNT_W'(VIT_WARMUP_STEPS);
  localparam logic [VIT_COUNT_W-1:0] FULL_STEPS = VIT_COUNT_W'(VIT_SURV_WORDS);
  localparam logic [VIT_COUNT_W-1:0] DECODED_STEPS = VIT_COUNT_W'(VIT_DECODED_STEPS);
  localparam logic [VIT_COUNT_W-1:0] BYTE_STEPS = VIT_COUNT_W'(8);
  localparam logic [VIT_COUNT_W-1:0] RELEASE_STEPS = VIT_COUNT_W'(VIT_DECODED_STEPS);
  localparam logic [VIT_COUNT_W-1:0] FIRST_RELEASE_STEPS = VIT_COUNT_W'(VIT_DECODED_STEPS - VIT_WARMUP_STEPS);
  localparam logic [VIT_COUNT_W-1:0] RING_STEPS = VIT_COUNT_W'(VIT_RING_STEPS);
  localparam logic [VIT_RING_ADDR_W-1:0] WARMUP = VIT_RING_ADDR_W'(VIT_WARMUP_STEPS);
  localparam logic [VIT_RING_ADDR_W-1:0] DECODED = VIT_RING_ADDR_W'(VIT_DECODED_STEPS);
  localparam logic [VIT_SURV_ADDR_W-1:0] LAST_ADDR = VIT_SURV_ADDR_W'(VIT_SURV_WORDS - 1);
  localparam zk_vit_byte_idx_t LAST_BYTE = VIT_BYTE_IDX_W'(VIT_BLOCK_BYTES - 1);

  logic             [VIT_RING_ADDR_W-1:0] head_r;
  logic             [VIT_RING_ADDR_W-1:0] decode_r;
  logic             [    VIT_COUNT_W-1:0] count_r;
  logic                                   first_r;
  logic                                   ending_r;
  logic             [VIT_RING_ADDR_W-1:0] end_addr_r;
  logic             [    VIT_COUNT_W-1:0] end_count_r;
  logic                                   epoch_set_r;
  zk_epoch_t                              epoch_r;
  zk_frame_t                              frame_r;
  logic                                   mark_pending_r;
  logic             [VIT_RING_ADDR_W-1:0] mark_addr_r;
  zk_epoch_t                              mark_epoch_r;
  zk_frame_t                              mark_frame_r;

  logic             [VIT_RING_ADDR_W-1:0] mark_offset;
  logic                                   mark_in_block;
  logic             [    VIT_COUNT_W-1:0] span;
  logic             [    VIT_COUNT_W-1:0] ahead;
  logic                                   whole;
  logic             [    VIT_COUNT_W-1:0] release_steps;
  logic                                   handover;
  logic             [    VIT_COUNT_W-1:0] count_nxt;
  logic             [    VIT_COUNT_W-1:0] end_count_nxt;
  zk_vit_byte_idx_t                       last_byte;
  logic             [VIT_RING_ADDR_W-1:0] ram_addr;

  // steps from the block base, and from the first decoded step, up to the end of the stream
  assign span = ending_r ? end_count_r : count_r;
  assign ahead = first_r ? span : span - WARMUP_STEPS;
  assign whole = ahead >= FULL_STEPS;

  // an ended stream runs its last blocks with what it has, down to one byte
  assign o_full = (count_r == RING_STEPS);
  assign o_first = first_r;
  assign o_eligible = ending_r ? (ahead >= BYTE_STEPS) : whole;

  // the last block of an ended stream hands the ring over to the stream after it
  assign release_steps = first_r ? FIRST_RELEASE_STEPS : RELEASE_STEPS;
  assign handover = ending_r && (ahead < BYTE_STEPS || (i_consume && ahead <= DECODED_STEPS));
  assign o_handover = handover;

  assign last_byte = (ahead >= DECODED_STEPS) ? LAST_BYTE : VIT_BYTE_IDX_W'(ahead[VIT_COUNT_W-1:3] - 1'b1);

  // frame start inside the decoded part of the next block; the only one past an ended stream
  // is the new stream's step 0
  assign mark_offset = mark_addr_r - decode_r;
  assign mark_in_block = mark_pending_r && (mark_offset < DECODED) &&
      !(ending_r && mark_addr_r == end_addr_r);

  always_comb begin
    o_launch_block.layer      = LAYER_A;
    o_launch_block.last_addr  = whole ? LAST_ADDR : VIT_SURV_ADDR_W'(ahead - 1'b1);
    o_launch_block.last_byte  = last_byte;
    o_launch_block.mark_valid = mark_in_block;
    o_launch_block.mark_byte  = mark_offset[3+:VIT_BYTE_IDX_W];
    o_launch_block.mark_epoch = mark_epoch_r;
    o_launch_block.mark_frame = mark_frame_r;
    o_launch_block.epoch      = epoch_r;
    o_launch_block.frame      = frame_r;
  end

  // occupancy of the ring and of the ended stream
  always_comb begin
    count_nxt = count_r + VIT_COUNT_W'(i_write);
    end_count_nxt = end_count_r;
    if (handover) begin
      count_nxt = count_nxt - end_count_r;
    end else if (i_consume) begin
      count_nxt = count_nxt - release_steps;
      end_count_nxt = end_count_r - release_steps;
    end
    if (i_end && !ending_r) begin
      end_count_nxt = i_consume ? count_r - release_steps : count_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      head_r   <= '0;
      decode_r <= '0;
      count_r  <= '0;
      first_r  <= 1'b1;
      ending_r <= 1'b0;
    end else if (i_write || i_end || i_consume || handover) begin
      count_r <= count_nxt;
      if (i_write) begin
        head_r <= head_r + 1'b1;
      end
      if (handover) begin
        decode_r <= end_addr_r;
        first_r  <= 1'b1;
        ending_r <= 1'b0;
      end else if (i_consume) begin
        decode_r <= decode_r + DECODED;
        first_r  <= 1'b0;
      end
      if (i_end && !ending_r) begin
        ending_r <= 1'b1;
      end
    end
  end

  // Reset although read only while ending_r, because count_r's next value is built from
  // end_count_r and a netlist started from X would otherwise keep count_r unknown through reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_addr_r  <= '0;
      end_count_r <= '0;
    end else begin
      if (i_end && !ending_r) begin
        end_addr_r <= head_r;
      end
      if ((i_end && !ending_r) || (ending_r && i_consume)) begin
        end_count_r <= end_count_nxt;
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
      .i_test_mode(i_test_mode),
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_consume |-> o_eligible);
  a_one_ended_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_end |-> !ending_r);
  a_warmup_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !first_r |-> span >= WARMUP_STEPS);
  a_one_frame_start_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_write && i_write_frame_start) |-> !mark_pending_r);
`endif

endmodule
