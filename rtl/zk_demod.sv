module zk_demod
  import zk_build_pkg::*;
  import zk_pkg::*;
  import zk_regs_pkg::*;
  import zk_fft_pkg::zk_fft_exp_t;
  import zk_pilot_pkg::zk_pilot_tm_t;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,

    // baseband input
    input logic                       i_bb_valid,
    input logic signed [SAMPLE_W-1:0] i_bb_i,
    input logic signed [SAMPLE_W-1:0] i_bb_q,

    // transport stream
    output logic       o_ts_tvalid,
    input  logic       i_ts_tready,
    output logic [7:0] o_ts_tdata,
    output logic       o_ts_tlast,
    output logic [2:0] o_ts_tuser,

    // apb4 completer
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [APB_STRB_W-1:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,

    output logic o_irq
);

  // carriers kept beside the center segment when pruned, so that the integer-offset
  // search of zk_pilot still sees the pilots of a signal offset by its full range
  localparam logic [zk_fft_pkg::FFT_MARGIN_W-1:0] PRUNE_MARGIN =
      zk_fft_pkg::FFT_MARGIN_W'(zk_pilot_pkg::OFFSET_MAX);

  // register block
  logic                                           dp_rst_n;
  zk_tbus_req_t                                   tbus_req;
  zk_tbus_rsp_t                                   tbus_rsp;
  zk_force_t                                      force_set;
  logic                                           commit;
  zk_tuning_t                                     tuning;
  zk_slot_bank_t                                  slot_bank;
  zk_lock_t                                       lock;
  zk_events_t                                     events;
  zk_layer_events_t                               layer_events;
  logic             [      LAYERS-1:0][MER_W-1:0] mer;

  // table owners
  zk_tbus_rsp_t                                   pilot_tbus_rsp;
  zk_tbus_rsp_t                                   tmcc_tbus_rsp;
  zk_tbus_rsp_t                                   fdi_tbus_rsp;
  zk_tbus_rsp_t                                   tdi_tbus_rsp;
  zk_tbus_rsp_t                                   demap_tbus_rsp;
  zk_tbus_rsp_t                                   rs_tbus_rsp;
  zk_tbus_rsp_t                                   ts_tbus_rsp;

  // zk_sync
  logic                                           td_valid;
  zk_sample_t                                     td_data;
  zk_td_tag_t                                     td_tag;
  logic                                           sample_strobe;
  logic                                           gi_lock;
  zk_mode_e                                       mode;
  zk_gi_e                                         gi;
  logic signed      [      FREQ_W-1:0]            cfo;
  logic signed      [      FREQ_W-1:0]            sfo;

  // zk_fft
  logic                                           prune;
  logic                                           fft_valid;
  logic                                           fft_ready;
  zk_cplx_t                                       fft_data;
  zk_tag_t                                        fft_tag;
  zk_fft_exp_t                                    fft_exp;
  logic signed      [      SAMPLE_W:0]            fft_move;
  logic                                           job_valid;
  logic                                           job_ready;
  zk_cplx_t                                       job_data;
  logic                                           job_narrow;
  logic                                           prof_valid;
  logic                                           prof_ready;
  zk_cplx_t                                       prof_data;
  zk_fft_exp_t                                    prof_exp;
  logic                                           prof_last;
  logic                                           overrun;

  // zk_pilot
  logic                                           pilot_valid;
  logic                                           pilot_ready;
  zk_cplx_t                                       pilot_data;
  zk_tag_t                                        pilot_tag;
  logic signed      [             7:0]            pilot_exp;
  logic                                           tm_valid;
  logic                                           tm_ready;
  zk_pilot_tm_t                                   tm_item;
  logic                                           offset_valid;
  logic signed      [             6:0]            offset;
  logic                                           cfo_valid;
  logic signed      [            15:0]            cfo_estimate;
  logic                                           sfo_valid;
  logic signed      [            23:0]            sfo_estimate;
  logic                                           offset_lock;
  logic                                           sp_lock;

  // zk_tmcc
  logic                                           frame_valid;
  logic                                           frame_load;
  logic                                           frame_force;
  logic             [             7:0]            frame_seq;
  logic             [             7:0]            frame_symbol;
  zk_epoch_t                                      epoch;
  zk_param_set_t                                  param_sets        [         2];
  zk_param_set_t    [             1:0]            param_sets_packed;
  logic             [             1:0]            switch_source;
  logic             [  LAYERS_MAX-1:0]            tmcc_restart;
  // zk_tmcc counts three layers, the small build decodes layer A only
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [  LAYERS_MAX-1:0]            tmcc_switch;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                           frame_lock;
  logic                                           param_switch;
  logic                                           param_mismatch;
  logic                                           cfg_tmcc_code;
  zk_tmcc_info_t                                  tmcc_info;
  logic                                           tmcc_frame_valid;
  logic             [   TMCC_BITS-1:0]            tmcc_frame;
  logic                                           ac_valid;
  zk_symbol_t                                     ac_symbol;
  logic             [  AC_COUNT_W-1:0]            ac_count;
  logic             [     AC_BITS-1:0]            ac_bits;

  // zk_chest
  logic                                           cell_valid;
  logic                                           cell_ready;
  zk_cell_t                                       cell_data;
  zk_tag_t                                        cell_tag;
  logic                                           path_valid;
  logic             [            12:0]            first_path;
  logic             [            12:0]            last_path;

  // zk_fdi
  logic                                           fdi_valid;
  logic                                           fdi_ready;
  zk_cell_t                                       fdi_data;
  zk_tag_t                                        fdi_tag;
  logic             [       MER_W-1:0]            fdi_mer           [LAYERS_MAX];

  // zk_tdi
  logic                                           tdi_valid;
  logic                                           tdi_ready;
  zk_cell_t                                       tdi_data;
  zk_btag_t                                       tdi_tag;
  logic             [    SEGMENTS-1:0]            segment_error;

  // zk_demap
  logic                                           llr_valid;
  logic                                           llr_ready;
  zk_llr_pair_t                                   llr_data;
  zk_btag_t                                       llr_tag;

  // zk_vit
  logic                                           byte_valid;
  logic                                           byte_ready;
  logic             [             7:0]            byte_data;
  zk_btag_t                                       byte_tag;

  // zk_rs
  logic                                           pkt_valid;
  logic                                           pkt_ready;
  logic             [             7:0]            pkt_data;
  zk_pkt_tag_t                                    pkt_tag;
  logic             [      LAYERS-1:0]            rs_corrected;
  logic             [      LAYERS-1:0]            rs_uncorrectable;

  // zk_ts
  logic                                           pilot_frame_start;
  logic                                           bank_switch;
  logic                                           bank_new;
  logic                                           bank_error;
  // three layers on both builds, the small build counts layer A only
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [  LAYERS_MAX-1:0]            ts_drop;
  logic             [  LAYERS_MAX-1:0]            ts_late;
  /* verilator lint_on UNUSEDSIGNAL */

  // unit status, read by the datapath reset checks below and by testbench measurements
  logic                                           sync_slip_insert;
  logic                                           sync_slip_skip;
  logic                                           fft_busy;
  logic                                           pilot_busy;
  logic                                           chest_busy;
  logic             [   TDI_BANKS-1:0]            tdi_bank_sleep;
  logic             [            31:0]            tdi_access_count;
  logic             [      LAYERS-1:0]            demap_running;
  logic                                           vit_busy;
  logic             [      LAYERS-1:0]            rs_locked;

  // top-level control
  logic             [  LAYERS_MAX-1:0]            layer_restart;
  logic                                           region_error;


  // register block
  zk_regs u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_test_mode       (i_test_mode),
      .i_apb_psel        (i_apb_psel),
      .i_apb_penable     (i_apb_penable),
      .i_apb_pwrite      (i_apb_pwrite),
      .i_apb_paddr       (i_apb_paddr),
      .i_apb_pwdata      (i_apb_pwdata),
      .i_apb_pstrb       (i_apb_pstrb),
      .i_apb_pprot       (i_apb_pprot),
      .o_apb_prdata      (o_apb_prdata),
      .o_apb_pready      (o_apb_pready),
      .o_apb_pslverr     (o_apb_pslverr),
      .o_irq             (o_irq),
      .o_dp_rst_n        (dp_rst_n),
      .o_tbus_req        (tbus_req),
      .i_tbus_rsp        (tbus_rsp),
      .o_force           (force_set),
      .o_commit          (commit),
      .o_tuning          (tuning),
      .o_slot_bank       (slot_bank),
      .i_slot_switch     (bank_switch),
      .i_slot_switch_bank(bank_new),
      .i_lock            (lock),
      .i_sync_mode       (mode),
      .i_sync_gi         (gi),
      .i_cfo             (cfo),
      .i_sfo             (sfo),
      .i_mer             (mer),
      .i_events          (events),
      .i_layer_events    (layer_events),
      .i_tmcc_info       (tmcc_info),
      .i_tmcc_frame_valid(tmcc_frame_valid),
      .i_tmcc_frame      (tmcc_frame),
      .i_ac_valid        (ac_valid),
      .i_ac_symbol       (ac_symbol),
      .i_ac_count        (ac_count),
      .i_ac_bits         (ac_bits)
  );

  // each owner answers only its own tables, so the responses are ORed
  assign tbus_rsp = pilot_tbus_rsp | tmcc_tbus_rsp | fdi_tbus_rsp | tdi_tbus_rsp | demap_tbus_rsp
      | rs_tbus_rsp | ts_tbus_rsp;

  // status to the register block
  assign lock.gi = gi_lock;
  assign lock.offset = offset_lock;
  assign lock.sp = sp_lock;
  assign lock.frame = frame_lock;

  assign events.param_switch = param_switch;
  assign events.param_mismatch = param_mismatch;
  assign events.symbol_overrun = overrun;
  assign events.cfg_tmcc_code = cfg_tmcc_code;
  assign events.cfg_tdi_region = region_error;
  assign events.cfg_slot_bank = bank_error;

  assign layer_events.rs_corrected = rs_corrected;
  assign layer_events.rs_uncorrectable = rs_uncorrectable;
  assign layer_events.ts_dropped = ts_drop[LAYERS-1:0];
  assign layer_events.ts_late = ts_late[LAYERS-1:0];

  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      mer[layer] = fdi_mer[layer];
    end
  end

  // synchronization
  zk_sync u_sync (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_dp_rst_n         (dp_rst_n),
      .i_test_mode        (i_test_mode),
      .i_bb_valid         (i_bb_valid),
      .i_bb_i             (i_bb_i),
      .i_bb_q             (i_bb_q),
      .i_force_mode_en    (force_set.mode_en),
      .i_force_mode       (force_set.mode),
      .i_force_gi_en      (force_set.gi_en),
      .i_force_gi         (force_set.gi),
      .i_gi_threshold     (zk_sync_pkg::GI_THRESHOLD_RESET),
      .i_lock_hysteresis  (tuning.lock_hysteresis.gi),
      .i_frame_lock       (frame_lock),
      .i_sp_lock          (sp_lock),
      .i_impulse_threshold(tuning.impulse_threshold),
      .i_move_margin      (zk_sync_pkg::MOVE_MARGIN_RESET),
      .i_offset_valid     (offset_valid),
      .i_offset           (offset),
      .i_cfo_valid        (cfo_valid),
      .i_cfo              (cfo_estimate),
      .i_sfo_valid        (sfo_valid),
      .i_sfo              (sfo_estimate),
      .i_path_valid       (path_valid),
      .i_first_path       ($signed(first_path)),
      .i_last_path        ($signed(last_path)),
      .i_path_narrow      (job_narrow),
      .o_td_valid         (td_valid),
      .o_td_data          (td_data),
      .o_td_tag           (td_tag),
      .o_sample_strobe    (sample_strobe),
      .o_gi_lock          (gi_lock),
      .o_mode             (mode),
      .o_gi               (gi),
      .o_cfo              (cfo),
      .o_sfo              (sfo),
      .o_slip_insert      (sync_slip_insert),
      .o_slip_skip        (sync_slip_skip)
  );

  // fft and delay-profile ifft
  zk_fft u_fft (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_dp_rst_n    (dp_rst_n),
      .i_test_mode   (i_test_mode),
      .i_enable      (gi_lock),
      .i_mode        (mode),
      .i_prune       (prune),
      .i_prune_margin(PRUNE_MARGIN),
      .i_td_valid    (td_valid),
      .i_td_data     (td_data),
      .i_td_tag      (td_tag),
      .o_fd_valid    (fft_valid),
      .i_fd_ready    (fft_ready),
      .o_fd_data     (fft_data),
      .o_fd_tag      (fft_tag),
      .o_fd_exp      (fft_exp),
      .o_fd_move     (fft_move),
      .i_job_valid   (job_valid),
      .o_job_ready   (job_ready),
      .i_job_data    (job_data),
      .i_job_narrow  (job_narrow),
      .o_prof_valid  (prof_valid),
      .i_prof_ready  (prof_ready),
      .o_prof_data   (prof_data),
      .o_prof_exp    (prof_exp),
      .o_prof_last   (prof_last),
      .o_overrun     (overrun),
      .o_busy        (fft_busy)
  );

  // pilots
  zk_pilot u_pilot (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_dp_rst_n    (dp_rst_n),
      .i_test_mode   (i_test_mode),
      .i_gi_lock     (gi_lock),
      .i_mode        (mode),
      .i_param_sets  (param_sets),
      .i_epoch       (epoch),
      .i_frame_valid (frame_valid),
      .i_frame_load  (frame_load),
      .i_frame_force (frame_force),
      .i_frame_seq   (frame_seq),
      .i_frame_symbol(frame_symbol),
      .i_hyst_offset (tuning.lock_hysteresis.offset),
      .i_hyst_sp     (tuning.lock_hysteresis.sp),
      .i_fd_valid    (fft_valid),
      .o_fd_ready    (fft_ready),
      .i_fd_data     (fft_data),
      .i_fd_tag      (fft_tag),
      .i_fd_exp      (fft_exp),
      .i_fd_move     (fft_move),
      .o_fd_valid    (pilot_valid),
      .i_fd_ready    (pilot_ready),
      .o_fd_data     (pilot_data),
      .o_fd_tag      (pilot_tag),
      .o_fd_exp      (pilot_exp),
      .o_tm_valid    (tm_valid),
      .i_tm_ready    (tm_ready),
      .o_tm_item     (tm_item),
      .o_offset_valid(offset_valid),
      .o_offset      (offset),
      .o_cfo_valid   (cfo_valid),
      .o_cfo         (cfo_estimate),
      .o_sfo_valid   (sfo_valid),
      .o_sfo         (sfo_estimate),
      .o_offset_lock (offset_lock),
      .o_sp_lock     (sp_lock),
      .o_busy        (pilot_busy),
      .i_tbus_req    (tbus_req),
      .o_tbus_rsp    (pilot_tbus_rsp)
  );

  // tmcc, frame timing and parameter sets
  zk_tmcc u_tmcc (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_dp_rst_n        (dp_rst_n),
      .i_test_mode       (i_test_mode),
      .i_gi_lock         (gi_lock),
      .i_tm_valid        (tm_valid),
      .o_tm_ready        (tm_ready),
      .i_tm_item         (tm_item),
      .i_force           (force_set),
      .i_commit          (commit),
      .i_sync_tolerance  (tuning.sync_tolerance),
      .i_hyst_frame      (tuning.lock_hysteresis.frame),
      .o_frame_valid     (frame_valid),
      .o_frame_load      (frame_load),
      .o_frame_force     (frame_force),
      .o_frame_seq       (frame_seq),
      .o_frame_symbol    (frame_symbol),
      .o_epoch           (epoch),
      .o_param_sets      (param_sets),
      .o_switch_source   (switch_source),
      .o_layer_restart   (tmcc_restart),
      .o_layer_switch    (tmcc_switch),
      .o_frame_lock      (frame_lock),
      .o_param_switch    (param_switch),
      .o_param_mismatch  (param_mismatch),
      .o_cfg_tmcc_code   (cfg_tmcc_code),
      .o_info            (tmcc_info),
      .o_tmcc_frame_valid(tmcc_frame_valid),
      .o_tmcc_frame      (tmcc_frame),
      .o_ac_valid        (ac_valid),
      .o_ac_symbol       (ac_symbol),
      .o_ac_count        (ac_count),
      .o_ac_bits         (ac_bits),
      .i_tbus_req        (tbus_req),
      .o_tbus_rsp        (tmcc_tbus_rsp)
  );

  assign param_sets_packed[0] = param_sets[0];
  assign param_sets_packed[1] = param_sets[1];

  // channel estimation and equalization
  zk_chest u_chest (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dp_rst_n      (dp_rst_n),
      .i_test_mode     (i_test_mode),
      .i_mode          (mode),
      .i_gi            (gi),
      .i_param_sets    (param_sets),
      .i_fd_valid      (pilot_valid),
      .o_fd_ready      (pilot_ready),
      .i_fd_data       (pilot_data),
      .i_fd_tag        (pilot_tag),
      .i_fd_exp        (pilot_exp),
      .o_cell_valid    (cell_valid),
      .i_cell_ready    (cell_ready),
      .o_cell_data     (cell_data),
      .o_cell_tag      (cell_tag),
      .i_path_threshold(tuning.path_threshold),
      .i_job_ready     (job_ready),
      .i_prof_valid    (prof_valid),
      .i_prof_data     (prof_data),
      .i_prof_exp      ($unsigned(prof_exp)),
      .i_prof_last     (prof_last),
      .o_job_valid     (job_valid),
      .o_job_data      (job_data),
      .o_job_narrow    (job_narrow),
      .o_prof_ready    (prof_ready),
      .o_path_valid    (path_valid),
      .o_first_path    (first_path),
      .o_last_path     (last_path),
      .o_busy          (chest_busy)
  );

  // frequency deinterleaving
  zk_fdi u_fdi (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dp_rst_n  (dp_rst_n),
      .i_test_mode (i_test_mode),
      .i_in_valid  (cell_valid),
      .o_in_ready  (cell_ready),
      .i_in_data   (cell_data),
      .i_in_tag    (cell_tag),
      .o_out_valid (fdi_valid),
      .i_out_ready (fdi_ready),
      .o_out_data  (fdi_data),
      .o_out_tag   (fdi_tag),
      .o_mer       (fdi_mer),
      .i_mode      (mode),
      .i_param_sets(param_sets),
      .i_tbus_req  (tbus_req),
      .o_tbus_rsp  (fdi_tbus_rsp)
  );

  // time deinterleaving
  zk_tdi u_tdi (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_dp_rst_n     (dp_rst_n),
      .i_test_mode    (i_test_mode),
      .i_in_valid     (fdi_valid),
      .o_in_ready     (fdi_ready),
      .i_in_data      (fdi_data),
      .i_in_tag       (fdi_tag),
      .o_out_valid    (tdi_valid),
      .i_out_ready    (tdi_ready),
      .o_out_data     (tdi_data),
      .o_out_tag      (tdi_tag),
      .i_mode         (mode),
      .i_param_sets   (param_sets),
      .i_layer_restart(layer_restart),
      .i_tbus_req     (tbus_req),
      .o_tbus_rsp     (tdi_tbus_rsp),
      .o_segment_error(segment_error),
      .o_bank_sleep   (tdi_bank_sleep),
      .o_access_count (tdi_access_count)
  );

  // demapping and depuncturing
  zk_demap u_demap (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_dp_rst_n     (dp_rst_n),
      .i_test_mode    (i_test_mode),
      .i_cell_valid   (tdi_valid),
      .o_cell_ready   (tdi_ready),
      .i_cell_data    (tdi_data),
      .i_cell_tag     (tdi_tag),
      .o_llr_valid    (llr_valid),
      .i_llr_ready    (llr_ready),
      .o_llr_data     (llr_data),
      .o_llr_tag      (llr_tag),
      .i_param_sets   (param_sets_packed),
      .i_mode         (mode),
      .i_layer_restart(layer_restart[LAYERS-1:0]),
      .i_tbus_req     (tbus_req),
      .o_tbus_rsp     (demap_tbus_rsp),
      .o_running      (demap_running)
  );

  // viterbi decoding
  zk_vit u_vit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dp_rst_n  (dp_rst_n),
      .i_test_mode (i_test_mode),
      .i_llr_valid (llr_valid),
      .o_llr_ready (llr_ready),
      .i_llr_data  (llr_data),
      .i_llr_tag   (llr_tag),
      .i_restart   (layer_restart[LAYERS-1:0]),
      .i_switch    (tmcc_switch[LAYERS-1:0]),
      .o_byte_valid(byte_valid),
      .i_byte_ready(byte_ready),
      .o_byte_data (byte_data),
      .o_byte_tag  (byte_tag),
      .o_busy      (vit_busy)
  );

  // reed-solomon decoding
  zk_rs u_rs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_dp_rst_n     (dp_rst_n),
      .i_test_mode    (i_test_mode),
      .i_byte_valid   (byte_valid),
      .o_byte_ready   (byte_ready),
      .i_byte_data    (byte_data),
      .i_byte_tag     (byte_tag),
      .o_pkt_valid    (pkt_valid),
      .i_pkt_ready    (pkt_ready),
      .o_pkt_data     (pkt_data),
      .o_pkt_tag      (pkt_tag),
      .i_restart      (layer_restart[LAYERS-1:0]),
      .i_switch       (tmcc_switch[LAYERS-1:0]),
      .o_locked       (rs_locked),
      .o_corrected    (rs_corrected),
      .o_uncorrectable(rs_uncorrectable),
      .i_tbus_req     (tbus_req),
      .o_tbus_rsp     (rs_tbus_rsp)
  );

  // transport-stream output
  zk_ts u_ts (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dp_rst_n      (dp_rst_n),
      .i_test_mode     (i_test_mode),
      .i_pkt_valid     (pkt_valid),
      .o_pkt_ready     (pkt_ready),
      .i_pkt_data      (pkt_data),
      .i_pkt_tag       (pkt_tag),
      .i_sample_strobe (sample_strobe),
      .i_frame_start   (pilot_frame_start),
      .i_frame         (pilot_tag.frame),
      .i_epoch         (pilot_tag.epoch),
      .i_mode          (mode),
      .i_gi            (gi),
      .i_output_delay  (tuning.ts_start_delay),
      .i_switch_source (switch_source),
      .i_bank_active   (slot_bank.active),
      .i_bank_ready    (slot_bank.ready),
      .i_bank_source   (slot_bank.source),
      .o_bank_switch   (bank_switch),
      .o_bank_new      (bank_new),
      .o_bank_error    (bank_error),
      .o_drop          (ts_drop),
      .o_late          (ts_late),
      .i_tbus_req      (tbus_req),
      .o_tbus_rsp      (ts_tbus_rsp),
      .o_ts_tvalid     (o_ts_tvalid),
      .i_ts_tready     (i_ts_tready),
      .o_ts_tdata      (o_ts_tdata),
      .o_ts_tlast      (o_ts_tlast),
      .o_ts_tuser      (o_ts_tuser)
  );

  // layer restarts, pruning and the region event
  zk_demod_control u_control (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_dp_rst_n         (dp_rst_n),
      .i_gi_lock          (gi_lock),
      .i_offset_lock      (offset_lock),
      .i_sp_lock          (sp_lock),
      .i_frame_valid      (frame_valid),
      .i_param_set        (param_sets[epoch[0]]),
      .i_commit_partial_rx(force_set.params.partial_rx),
      .i_tmcc_restart     (tmcc_restart),
      .i_overrun          (overrun),
      .i_segment_error    (segment_error),
      .o_layer_restart    (layer_restart),
      .o_prune            (prune),
      .o_region_error     (region_error)
  );

  // frame starts for the output frame timing of zk_ts
  assign pilot_frame_start = pilot_valid && pilot_ready && pilot_tag.frame_start;

`ifndef SYNTHESIS
  // transport-stream port
  logic [7:0] ts_byte_count_r;
  logic [2:0] ts_tuser_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ts_byte_count_r <= '0;
      ts_tuser_r      <= '0;
    end else if (o_ts_tvalid && i_ts_tready) begin
      ts_byte_count_r <= o_ts_tlast ? 8'd0 : ts_byte_count_r + 8'd1;
      ts_tuser_r      <= o_ts_tuser;
    end
  end

  a_ts_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_ts_tvalid);
  a_ts_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ts_tvalid && !i_ts_tready |=> o_ts_tvalid && $stable(
      {o_ts_tdata, o_ts_tlast, o_ts_tuser}
  ));
  a_ts_tlast_188 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ts_tvalid |-> o_ts_tlast == (ts_byte_count_r == 8'(unsigned'(TS_PACKET_BYTES - 1))));
  a_ts_sync_byte :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ts_tvalid && ts_byte_count_r == 8'd0 |-> o_ts_tdata == 8'h47);
  a_ts_tuser_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ts_tvalid && ts_byte_count_r != 8'd0 |-> o_ts_tuser == ts_tuser_r);

  // apb completer
  a_apb_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_apb_pready);
  a_apb_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_apb_pready |-> i_apb_psel && i_apb_penable);
  a_apb_error_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apb_pslverr |-> o_apb_pready);
  a_apb_ready_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apb_pready |=> !o_apb_pready);

  // every datapath unit idles under the datapath reset
  a_dp_reset_idle :
  assert property (@(posedge i_clk) !dp_rst_n |=> !sync_slip_insert && !sync_slip_skip && !fft_busy
      && !pilot_busy && !chest_busy && &tdi_bank_sleep && demap_running == '0 && !vit_busy
      && rs_locked == '0);
  a_tdi_access_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> tdi_access_count >= $past(
      tdi_access_count
  ));

  // table bus
  a_tbus_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {
        pilot_tbus_rsp.ack,
        tmcc_tbus_rsp.ack,
        fdi_tbus_rsp.ack,
        tdi_tbus_rsp.ack,
        demap_tbus_rsp.ack,
        rs_tbus_rsp.ack,
        ts_tbus_rsp.ack
      }
  ));

  // the responses are ORed, so an owner drives zeros while it does not answer
  a_tbus_idle_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pilot_tbus_rsp.ack || pilot_tbus_rsp == '0) && (tmcc_tbus_rsp.ack || tmcc_tbus_rsp == '0)
      && (fdi_tbus_rsp.ack || fdi_tbus_rsp == '0) && (tdi_tbus_rsp.ack || tdi_tbus_rsp == '0)
      && (demap_tbus_rsp.ack || demap_tbus_rsp == '0) && (rs_tbus_rsp.ack || rs_tbus_rsp == '0)
      && (ts_tbus_rsp.ack || ts_tbus_rsp == '0));
`endif

endmodule
