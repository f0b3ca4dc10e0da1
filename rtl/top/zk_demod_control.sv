module zk_demod_control
  import zk_build_pkg::*;
  import zk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,

    // acquisition state
    input logic          i_gi_lock,
    input logic          i_offset_lock,
    input logic          i_sp_lock,
    input logic          i_frame_valid,
    // the transmitted partial flag concerns zk_fdi only
    /* verilator lint_off UNUSEDSIGNAL */
    input zk_param_set_t i_param_set,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          i_commit_partial_rx,

    // restart sources
    input logic [LAYERS_MAX-1:0] i_tmcc_restart,
    input logic                  i_overrun,
    input logic [  SEGMENTS-1:0] i_segment_error,

    output logic [LAYERS_MAX-1:0] o_layer_restart,
    output logic                  o_prune,
    output logic                  o_region_error
);

  logic                  dp_rst_n;
  logic [LAYERS_MAX-1:0] coherent;
  logic                  sp_required;
  logic                  sp_held;
  logic                  locked;
  logic                  gi_lock_r;
  logic                  offset_lock_r;
  logic                  sp_lock_r;
  logic                  frame_valid_r;
  logic                  lock_loss;
  logic                  restart_r;
  logic                  prune_r;
  logic [  SEGMENTS-1:0] segment_error_r;
  logic                  region_error_r;

  assign dp_rst_n = i_rst_n && i_dp_rst_n;

  // sp lock counts only while a received segment is coherent
  always_comb begin
    for (int layer = 0; layer < LAYERS_MAX; layer++) begin
      coherent[layer] = (i_param_set.layer[layer].modulation inside {MOD_QPSK, MOD_16QAM, MOD_64QAM})
          && i_param_set.layer[layer].segments != 4'd0 && i_param_set.layer[layer].segments != 4'd15;
    end
  end

  // the small build receives segment 0 alone, which carries layer A
  assign sp_required = (SMALL_BUILD || i_param_set.partial_rx) ? coherent[LAYER_A] : |coherent;
  assign sp_held = i_sp_lock || !sp_required;
  assign locked = i_gi_lock && i_offset_lock && sp_held && i_frame_valid;

  // lock history
  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      gi_lock_r     <= 1'b0;
      offset_lock_r <= 1'b0;
      sp_lock_r     <= 1'b0;
      frame_valid_r <= 1'b0;
    end else begin
      gi_lock_r     <= i_gi_lock;
      offset_lock_r <= i_offset_lock;
      sp_lock_r     <= i_sp_lock;
      frame_valid_r <= i_frame_valid;
    end
  end

  // an sp lock that becomes required while low (leaving partial reception on a
  // differential segment) is not a loss, so layer a streams on
  assign lock_loss = (gi_lock_r && !i_gi_lock) || (offset_lock_r && !i_offset_lock)
      || (sp_required && sp_lock_r && !i_sp_lock) || (frame_valid_r && !i_frame_valid);

  // a lost lock or a dropped symbol restarts every layer
  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      restart_r <= 1'b0;
    end else begin
      restart_r <= lock_loss || i_overrun;
    end
  end

  assign o_layer_restart = i_tmcc_restart | {LAYERS_MAX{restart_r}};

  // pruning stops as soon as whole-band reception is committed, because symbol 0
  // of the new frame is collected before the switch reaches the set in use
  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      prune_r <= 1'b0;
    end else begin
      prune_r <= i_param_set.partial_rx && i_commit_partial_rx && locked;
    end
  end

  assign o_prune = prune_r;

  // region overflow event
  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      segment_error_r <= '0;
      region_error_r  <= 1'b0;
    end else begin
      segment_error_r <= i_segment_error;
      region_error_r  <= |(i_segment_error & ~segment_error_r);
    end
  end

  assign o_region_error = region_error_r;

`ifndef SYNTHESIS
  a_overrun_pulse :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) i_overrun |=> !i_overrun);
`endif

endmodule
