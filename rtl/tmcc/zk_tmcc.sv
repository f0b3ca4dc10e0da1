module zk_tmcc
  import zk_build_pkg::*;
  import zk_pkg::*;
  import zk_regs_pkg::*;
  import zk_pilot_pkg::*;
  import zk_tmcc_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_dp_rst_n,
    input  logic                           i_test_mode,
    input  logic                           i_gi_lock,
    input  logic                           i_tm_valid,
    output logic                           o_tm_ready,
    input  zk_pilot_tm_t                   i_tm_item,
    input  zk_force_t                      i_force,
    input  logic                           i_commit,
    input  logic          [           3:0] i_sync_tolerance,
    input  logic          [           3:0] i_hyst_frame,
    output logic                           o_frame_valid,
    output logic                           o_frame_load,
    output logic                           o_frame_force,
    output logic          [           7:0] o_frame_seq,
    output logic          [           7:0] o_frame_symbol,
    output zk_epoch_t                      o_epoch,
    output zk_param_set_t                  o_param_sets      [2],
    output logic          [           1:0] o_switch_source,
    output logic          [LAYERS_MAX-1:0] o_layer_restart,
    output logic          [LAYERS_MAX-1:0] o_layer_switch,
    output logic                           o_frame_lock,
    output logic                           o_param_switch,
    output logic                           o_param_mismatch,
    output logic                           o_cfg_tmcc_code,
    output zk_tmcc_info_t                  o_info,
    output logic                           o_tmcc_frame_valid,
    output logic          [ TMCC_BITS-1:0] o_tmcc_frame,
    output logic                           o_ac_valid,
    output zk_symbol_t                     o_ac_symbol,
    output logic          [AC_COUNT_W-1:0] o_ac_count,
    output logic          [   AC_BITS-1:0] o_ac_bits,
    input  zk_tbus_req_t                   i_tbus_req,
    output zk_tbus_rsp_t                   o_tbus_rsp
);

  logic            symbol_valid;
  zk_tmcc_symbol_t symbol;
  logic            frame_valid;
  logic            frame_tracked;
  logic            parse;
  logic            boundary;
  zk_tmcc_erased_t erased;
  zk_tmcc_segment_bits_t segment_bits;
  zk_tmcc_layout_e [CHOICE_SEGMENTS-1:0] known_r;
  zk_tmcc_layout_e [CHOICE_SEGMENTS-1:0] choice;
  zk_tmcc_layout_e [CHOICE_SEGMENTS-1:0] layout;

  // unit clock
  logic clk;
  logic activity;
  logic detect_busy;
  logic frame_busy;
  logic params_busy;

  assign activity = i_tm_valid || i_commit || detect_busy || frame_busy || params_busy
      || i_tbus_req.valid || o_tbus_rsp.ack;

  zk_idle_cg u_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(i_dp_rst_n),
      .i_test_mode(i_test_mode),
      .i_activity(activity),
      .o_clk     (clk)
  );

  zk_tmcc_detect u_detect (
      .i_clk         (clk),
      .i_rst_n       (i_rst_n),
      .i_dp_rst_n    (i_dp_rst_n),
      .i_test_mode   (i_test_mode),
      .i_tm_valid    (i_tm_valid),
      .o_tm_ready    (o_tm_ready),
      .i_tm_item     (i_tm_item),
      .i_layout      (layout),
      .o_symbol_valid(symbol_valid),
      .o_symbol      (symbol),
      .o_segment_bits(segment_bits),
      .o_ac_valid    (o_ac_valid),
      .o_ac_symbol   (o_ac_symbol),
      .o_ac_count    (o_ac_count),
      .o_ac_bits     (o_ac_bits),
      .o_busy        (detect_busy)
  );

  zk_tmcc_frame u_frame (
      .i_clk           (clk),
      .i_rst_n         (i_rst_n),
      .i_dp_rst_n      (i_dp_rst_n),
      .i_gi_lock       (i_gi_lock),
      .i_symbol_valid  (symbol_valid),
      .i_symbol        (symbol),
      .i_segment_bits  (segment_bits),
      .i_known         (known_r),
      .i_sync_tolerance(i_sync_tolerance),
      .i_hyst_frame    (i_hyst_frame),
      .i_force         (i_force),
      .i_commit        (i_commit),
      .o_frame_valid   (frame_valid),
      .o_frame_tracked (frame_tracked),
      .o_frame_load    (o_frame_load),
      .o_frame_force   (o_frame_force),
      .o_frame_seq     (o_frame_seq),
      .o_frame_symbol  (o_frame_symbol),
      .o_frame_lock    (o_frame_lock),
      .o_choice        (choice),
      .o_parse         (parse),
      .o_boundary      (boundary),
      .o_bits          (o_tmcc_frame),
      .o_erased        (erased),
      .o_raw_valid     (o_tmcc_frame_valid),
      .o_busy          (frame_busy)
  );

  assign o_frame_valid = frame_valid;

  // segment layouts: the set in use where it gives one, else the choice from the segment's head
  always_ff @(posedge clk) begin
    if (!i_rst_n || !i_dp_rst_n) begin
      known_r <= '{default: LAYOUT_NONE};
    end else begin
      for (int segment = 0; segment < CHOICE_SEGMENTS; segment++) begin
        known_r[segment] <= set_layout(o_info.current, segment);
      end
    end
  end

  always_comb begin
    for (int segment = 0; segment < CHOICE_SEGMENTS; segment++) begin
      layout[segment] = (known_r[segment] != LAYOUT_NONE) ? known_r[segment] : choice[segment];
    end
  end

  zk_tmcc_params u_params (
      .i_clk           (clk),
      .i_rst_n         (i_rst_n),
      .i_dp_rst_n      (i_dp_rst_n),
      .i_test_mode     (i_test_mode),
      .i_frame_valid   (frame_valid),
      .i_frame_tracked (frame_tracked),
      .i_parse         (parse),
      .i_boundary      (boundary),
      .i_bits          (o_tmcc_frame),
      .i_force         (i_force),
      .i_erased        (erased),
      .i_commit        (i_commit),
      .o_epoch         (o_epoch),
      .o_param_sets    (o_param_sets),
      .o_switch_source (o_switch_source),
      .o_layer_restart (o_layer_restart),
      .o_layer_switch  (o_layer_switch),
      .o_param_switch  (o_param_switch),
      .o_param_mismatch(o_param_mismatch),
      .o_cfg_tmcc_code (o_cfg_tmcc_code),
      .o_info          (o_info),
      .i_tbus_req      (i_tbus_req),
      .o_tbus_rsp      (o_tbus_rsp),
      .o_busy          (params_busy)
  );

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_dp_rst_n) $onehot0(
      {o_param_switch, parse}
  ) || !parse);
`endif

endmodule
