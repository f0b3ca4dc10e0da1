module zk_vit_out
  import zk_pkg::*;
  import zk_vit_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_test_mode,
    input logic [VIT_LAYERS-1:0] i_restart,

    // filling by traceback
    output logic                   o_half_free,
    input  logic                   i_claim,
    input  zk_layer_e              i_claim_layer,
    input  logic                   i_byte_write,
    input  zk_vit_byte_idx_t       i_byte_index,
    input  logic             [7:0] i_byte_data,
    input  logic                   i_commit,
    input  zk_vit_block_t          i_commit_block,

    // byte stream
    output logic           o_byte_valid,
    input  logic           i_byte_ready,
    output logic     [7:0] o_byte_data,
    output zk_btag_t       o_byte_tag,
    output logic           o_busy
);

  typedef enum logic [1:0] {
    HALF_FREE,
    HALF_FILLING,
    HALF_FULL
  } half_state_e;

  half_state_e half_state_r[2];
  zk_vit_block_t half_block_r[2];
  zk_layer_e fill_layer_r;
  logic fill_half_r;
  logic older_r;
  logic draining_r;
  logic drain_half_r;
  zk_vit_byte_idx_t drain_index_r;
  logic pending_r;
  zk_btag_t pending_tag_r;
  logic out_valid_r;
  logic [7:0] out_data_r;
  zk_btag_t out_tag_r;

  logic free_half;
  logic [1:0] half_dropped;
  logic [1:0] half_full;
  logic next_half;
  logic drain_read;
  logic out_taken;
  logic pending_dropped;
  logic out_dropped;
  logic [7:0] ram_rdata;
  logic [VIT_BYTE_IDX_W:0] ram_addr;
  // the survivor address of the last step is traceback's only
  /* verilator lint_off UNUSEDSIGNAL */
  zk_vit_block_t drain_block;
  /* verilator lint_on UNUSEDSIGNAL */
  zk_btag_t drain_tag;

  // restart of a layer frees its halves
  function automatic logic layer_restarted(input zk_layer_e layer,
                                           input logic [VIT_LAYERS-1:0] restart);
    logic hit;
    hit = 1'b0;
    for (int l = 0; l < VIT_LAYERS; l++) begin
      if (restart[l] && layer == zk_layer_e'(l)) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      half_full[h] = (half_state_r[h] == HALF_FULL);
      if (half_state_r[h] == HALF_FULL) begin
        half_dropped[h] = layer_restarted(half_block_r[h].layer, i_restart);
      end else begin
        half_dropped[h] = (half_state_r[h] == HALF_FILLING) &&
            layer_restarted(fill_layer_r, i_restart);
      end
    end
  end

  assign o_half_free = (half_state_r[0] == HALF_FREE) || (half_state_r[1] == HALF_FREE);
  assign free_half = (half_state_r[0] == HALF_FREE) ? 1'b0 : 1'b1;
  assign next_half = (half_full[0] && half_full[1]) ? older_r : half_full[1];

  // drain pointer
  assign drain_block = half_block_r[drain_half_r];
  assign drain_read = draining_r && half_full[drain_half_r] && !half_dropped[drain_half_r]
      && !pending_r && !out_valid_r && !i_byte_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      draining_r <= 1'b0;
    end else if (draining_r) begin
      if (!half_full[drain_half_r] || half_dropped[drain_half_r]
          || (drain_read && drain_index_r == drain_block.last_byte)) begin
        draining_r <= 1'b0;
      end
    end else if (half_full != 2'b00) begin
      draining_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!draining_r && half_full != 2'b00) begin
      drain_half_r  <= next_half;
      drain_index_r <= '0;
    end else if (drain_read) begin
      drain_index_r <= drain_index_r + 1'b1;
    end
  end

  // half states
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_state_r[0] <= HALF_FREE;
      half_state_r[1] <= HALF_FREE;
      older_r <= 1'b0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (half_dropped[h]) begin
          half_state_r[h] <= HALF_FREE;
        end else if (i_claim && free_half == h[0]) begin
          half_state_r[h] <= HALF_FILLING;
        end else if (i_commit && fill_half_r == h[0]) begin
          half_state_r[h] <= HALF_FULL;
        end else if (drain_read && drain_half_r == h[0] && drain_index_r == drain_block.last_byte) begin
          half_state_r[h] <= HALF_FREE;
        end
      end
      if (i_commit) begin
        older_r <= half_full[!fill_half_r] ? !fill_half_r : fill_half_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_claim) begin
      fill_half_r  <= free_half;
      fill_layer_r <= i_claim_layer;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_commit) begin
      half_block_r[fill_half_r] <= i_commit_block;
    end
  end

  // byte tag
  always_comb begin
    drain_tag.layer = drain_block.layer;
    drain_tag.frame_start = drain_block.mark_valid && (drain_index_r == drain_block.mark_byte);
    drain_tag.epoch = (drain_block.mark_valid && (drain_index_r >= drain_block.mark_byte))
        ? drain_block.mark_epoch : drain_block.epoch;
    drain_tag.frame = (drain_block.mark_valid && (drain_index_r >= drain_block.mark_byte))
        ? drain_block.mark_frame : drain_block.frame;
    drain_tag.valid = 1'b1;
  end

  // buffer ram, traceback writes take the port first
  assign ram_addr = i_byte_write ? {fill_half_r, i_byte_index} : {drain_half_r, drain_index_r};

  zk_spram #(
      .DEPTH(2 * VIT_BLOCK_BYTES),
      .WIDTH(8)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_test_mode(i_test_mode),
      .i_ce   (i_rst_n && (i_byte_write || drain_read)),
      .i_we   (i_byte_write),
      .i_addr (ram_addr),
      .i_wdata(i_byte_data),
      .o_rdata(ram_rdata),
      .i_sleep(1'b0)
  );

  // one read in flight, then the output register
  assign pending_dropped = layer_restarted(pending_tag_r.layer, i_restart);

  // A restart withdraws the presented byte of its layer. zk_rs would take it as the first
  // byte of the new stream, and a 0x47 there starts a lock off the packet grid.
  assign out_dropped = out_valid_r && layer_restarted(out_tag_r.layer, i_restart);
  assign out_taken = out_valid_r && i_byte_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
    end else if (pending_r || drain_read) begin
      pending_r <= drain_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (drain_read) begin
      pending_tag_r <= drain_tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (pending_r || out_taken || out_dropped) begin
      out_valid_r <= pending_r && !pending_dropped;
    end
  end

  // reset with the valid, so the byte port is known before the first byte
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_data_r <= '0;
      out_tag_r  <= '0;
    end else if (pending_r) begin
      out_data_r <= ram_rdata;
      out_tag_r  <= pending_tag_r;
    end
  end

  assign o_byte_valid = out_valid_r;
  assign o_byte_data  = out_data_r;
  assign o_byte_tag   = out_tag_r;
  assign o_busy       = draining_r || (half_full != '0) || (half_dropped != '0) || pending_r
      || out_valid_r;

`ifndef SYNTHESIS
  a_claim_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_claim |-> o_half_free);
  a_write_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_byte_write |-> (half_state_r[fill_half_r] == HALF_FILLING));
  a_pending_lands_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |-> !out_valid_r);
  // every buffered byte leaves with the layer of the traceback that wrote it
  zk_layer_e byte_layer_r[2*VIT_BLOCK_BYTES];
  zk_layer_e pending_layer_r;

  always_ff @(posedge i_clk) begin
    if (i_byte_write) byte_layer_r[ram_addr] <= fill_layer_r;
    if (drain_read) pending_layer_r <= byte_layer_r[ram_addr];
  end

  a_commit_layer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit |-> (i_commit_block.layer == fill_layer_r));
  a_drain_layer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain_read |-> (byte_layer_r[ram_addr] == drain_tag.layer));
  a_out_layer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pending_r && !pending_dropped) |=> (o_byte_tag.layer == $past(
      pending_layer_r
  )));
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_byte_valid && !i_byte_ready && !out_dropped) |=> (o_byte_valid && $stable(
      o_byte_data
  ) && $stable(
      o_byte_tag
  )));
`endif

endmodule
