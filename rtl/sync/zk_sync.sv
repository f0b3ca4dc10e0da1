module zk_sync
  import zk_build_pkg::*;
  import zk_pkg::*;
  import zk_sync_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_dp_rst_n,
    input  logic                       i_test_mode,
    input  logic                       i_bb_valid,
    input  logic signed [SAMPLE_W-1:0] i_bb_i,
    input  logic signed [SAMPLE_W-1:0] i_bb_q,
    input  logic                       i_force_mode_en,
    input  zk_mode_e                   i_force_mode,
    input  logic                       i_force_gi_en,
    input  zk_gi_e                     i_force_gi,
    input  logic        [         7:0] i_gi_threshold,
    input  logic        [         3:0] i_lock_hysteresis,
    input  logic                       i_frame_lock,
    input  logic                       i_sp_lock,
    input  logic        [         7:0] i_impulse_threshold,
    input  logic        [         3:0] i_move_margin,
    input  logic                       i_offset_valid,
    input  logic signed [OFFSET_W-1:0] i_offset,
    input  logic                       i_cfo_valid,
    input  logic signed [CFO_IN_W-1:0] i_cfo,
    input  logic                       i_sfo_valid,
    input  logic signed [SFO_IN_W-1:0] i_sfo,
    input  logic                       i_path_valid,
    input  logic signed [  PATH_W-1:0] i_first_path,
    input  logic signed [  PATH_W-1:0] i_last_path,
    input  logic                       i_path_narrow,
    output logic                       o_td_valid,
    output zk_sample_t                 o_td_data,
    output zk_td_tag_t                 o_td_tag,
    output logic                       o_sample_strobe,
    output logic                       o_gi_lock,
    output zk_mode_e                   o_mode,
    output zk_gi_e                     o_gi,
    output logic signed [  FREQ_W-1:0] o_cfo,
    output logic signed [ RATIO_W-1:0] o_sfo,
    output logic                       o_slip_insert,
    output logic                       o_slip_skip
);

  logic rst_n;
  logic td_valid;
  logic strobe_r;
  zk_sample_t bb_sample;
  logic mixed_valid;
  zk_sample_t mixed;
  logic resampled_valid;
  zk_sample_t resampled;
  logic corr_valid;
  zk_sample_t corr_sample;
  zk_sync_sum_t corr_sum;
  logic [SUM_W-1:0] corr_mag;
  logic [POWER_W-1:0] corr_power;
  logic corr_full;
  logic corr_counted;
  logic corr_busy;
  logic restart;
  logic lock;
  logic accept;
  logic lost;
  zk_sync_sum_t peak_sum;
  logic [3:0] n_log2;
  logic [3:0] g_log2;
  logic [PERIOD_W-1:0] period;
  logic [PERIOD_W-1:0] timing;
  logic position_valid;
  logic [PERIOD_W-1:0] position;
  logic window_valid_r;
  logic [PERIOD_W-1:0] window_position_r;
  logic [ENERGY_W-1:0] average;
  logic impulse;
  logic angle_valid;
  logic signed [ANGLE_W-1:0] angle;
  logic signed [FREQ_W-1:0] freq;
  logic signed [RATIO_W-1:0] ratio;
  logic signed [RATIO_W-1:0] sample_ratio_r;

  // the whole unit is datapath
  assign rst_n = i_rst_n && i_dp_rst_n;

  // clock groups along the sample path, each running while it holds a sample
  logic nco_clk;
  logic farrow_clk;
  logic corr_clk;
  logic track_clk;
  logic cordic_clk;
  logic loops_clk;
  logic window_clk;
  logic nco_busy;
  logic farrow_busy;
  logic corr_active;
  logic impulse_busy;
  logic search_busy;
  logic cordic_busy;
  logic loops_busy;
  logic window_busy;

  zk_idle_cg u_nco_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(rst_n),
      .i_test_mode(i_test_mode),
      .i_activity((rst_n && i_bb_valid) || nco_busy),
      .o_clk     (nco_clk)
  );

  zk_idle_cg u_farrow_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(rst_n),
      .i_test_mode(i_test_mode),
      .i_activity(mixed_valid || farrow_busy),
      .o_clk     (farrow_clk)
  );

  zk_idle_cg u_corr_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(rst_n),
      .i_test_mode(i_test_mode),
      .i_activity(resampled_valid || restart || corr_active),
      .o_clk     (corr_clk)
  );

  // the impulse check and the search sample the correlator's threshold terms in
  // its busy slots, so they run through them
  zk_idle_cg u_track_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(rst_n),
      .i_test_mode(i_test_mode),
      .i_activity(corr_valid || corr_busy || impulse_busy || search_busy),
      .o_clk     (track_clk)
  );

  zk_idle_cg u_cordic_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(rst_n),
      .i_test_mode(i_test_mode),
      .i_activity(accept || cordic_busy || angle_valid),
      .o_clk     (cordic_clk)
  );

  zk_idle_cg u_loops_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(rst_n),
      .i_test_mode(i_test_mode),
      .i_activity(angle_valid || lost || loops_busy || i_offset_valid || i_cfo_valid
          || i_sfo_valid),
      .o_clk     (loops_clk)
  );

  zk_idle_cg u_window_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(rst_n),
      .i_test_mode(i_test_mode),
      .i_activity(position_valid || window_valid_r || window_busy || lost || i_path_valid),
      .o_clk     (window_clk)
  );

  assign bb_sample.i = i_bb_i;
  assign bb_sample.q = i_bb_q;

  zk_sync_nco u_nco (
      .i_clk   (nco_clk),
      .i_rst_n (rst_n),
      .i_valid (i_bb_valid),
      .i_sample(bb_sample),
      .i_freq  (freq),
      .o_valid (mixed_valid),
      .o_sample(mixed),
      .o_busy  (nco_busy)
  );

  // the ratio word travels with its input sample
  always_ff @(posedge nco_clk) begin
    if (i_bb_valid) begin
      sample_ratio_r <= ratio;
    end
  end

  zk_sync_farrow u_farrow (
      .i_clk   (farrow_clk),
      .i_rst_n (rst_n),
      .i_test_mode(i_test_mode),
      .i_valid (mixed_valid),
      .i_sample(mixed),
      .i_ratio (sample_ratio_r),
      .o_valid (resampled_valid),
      .o_sample(resampled),
      .o_insert(o_slip_insert),
      .o_skip  (o_slip_skip),
      .o_busy  (farrow_busy)
  );

  always_ff @(posedge corr_clk) begin
    if (!rst_n) begin
      strobe_r <= 1'b0;
    end else begin
      strobe_r <= resampled_valid;
    end
  end

  zk_sync_corr u_corr (
      .i_clk    (corr_clk),
      .i_rst_n  (rst_n),
      .i_test_mode(i_test_mode),
      .i_valid  (resampled_valid),
      .i_sample (resampled),
      .i_n_log2 (n_log2),
      .i_g_log2 (g_log2),
      .i_restart(restart),
      .o_valid  (corr_valid),
      .o_sample (corr_sample),
      .o_sum    (corr_sum),
      .o_mag    (corr_mag),
      .o_power  (corr_power),
      .o_full   (corr_full),
      .o_counted(corr_counted),
      .o_busy   (corr_busy),
      .o_active (corr_active)
  );

  zk_sync_impulse u_impulse (
      .i_clk      (track_clk),
      .i_rst_n    (rst_n),
      .i_valid    (corr_valid),
      .i_power    (corr_power),
      .i_busy     (corr_busy),
      .i_threshold(i_impulse_threshold),
      .o_average  (average),
      .o_flag     (impulse),
      .o_busy     (impulse_busy)
  );

  zk_sync_search u_search (
      .i_clk          (track_clk),
      .i_rst_n        (rst_n),
      .i_test_mode    (i_test_mode),
      .i_valid        (corr_valid),
      .i_mag          (corr_mag),
      .i_sum          (corr_sum),
      .i_full         (corr_full),
      .i_counted      (corr_counted),
      .i_busy         (corr_busy),
      .i_average      (average),
      .i_threshold    (i_gi_threshold),
      .i_hysteresis   (i_lock_hysteresis),
      .i_held         (i_frame_lock || i_sp_lock),
      .i_force_mode_en(i_force_mode_en),
      .i_force_mode   (i_force_mode),
      .i_force_gi_en  (i_force_gi_en),
      .i_force_gi     (i_force_gi),
      .o_restart      (restart),
      .o_lock         (lock),
      .o_accept       (accept),
      .o_lost         (lost),
      .o_peak_sum     (peak_sum),
      .o_mode         (o_mode),
      .o_gi           (o_gi),
      .o_n_log2       (n_log2),
      .o_g_log2       (g_log2),
      .o_period       (period),
      .o_timing       (timing),
      .o_sample_valid (position_valid),
      .o_position     (position),
      .o_busy         (search_busy)
  );

  zk_sync_cordic u_cordic (
      .i_clk   (cordic_clk),
      .i_rst_n (rst_n),
      .i_start (accept),
      .i_vector(peak_sum),
      .o_done  (angle_valid),
      .o_angle (angle),
      .o_busy  (cordic_busy)
  );

  zk_sync_loops u_loops (
      .i_clk         (loops_clk),
      .i_rst_n       (rst_n),
      .i_clear       (lost),
      .i_lock        (lock),
      .i_n_log2      (n_log2),
      .i_angle_valid (angle_valid),
      .i_angle       (angle),
      .i_offset_valid(i_offset_valid),
      .i_offset      (i_offset),
      .i_cfo_valid   (i_cfo_valid),
      .i_cfo         (i_cfo),
      .i_sfo_valid   (i_sfo_valid),
      .i_sfo         (i_sfo),
      .o_freq        (freq),
      .o_ratio       (ratio),
      .o_busy        (loops_busy)
  );

  // line up with the impulse flag
  always_ff @(posedge window_clk) begin
    if (!rst_n) begin
      window_valid_r <= 1'b0;
    end else begin
      window_valid_r <= position_valid;
    end
  end

  always_ff @(posedge window_clk) begin
    if (position_valid) begin
      window_position_r <= position;
    end
  end

  zk_sync_window u_window (
      .i_clk        (window_clk),
      .i_rst_n      (rst_n),
      .i_lock       (lock),
      .i_n_log2     (n_log2),
      .i_g_log2     (g_log2),
      .i_period     (period),
      .i_timing     (timing),
      .i_valid      (window_valid_r),
      .i_position   (window_position_r),
      .i_sample     (corr_sample),
      .i_impulse    (impulse),
      .i_margin     (i_move_margin),
      .i_path_valid (i_path_valid),
      .i_first_path (i_first_path),
      .i_last_path  (i_last_path),
      .i_path_narrow(i_path_narrow),
      .o_td_valid   (td_valid),
      .o_td_data    (o_td_data),
      .o_td_tag     (o_td_tag),
      .o_busy       (window_busy)
  );

  // nothing is presented from the first cycle of a reset
  assign o_td_valid = td_valid && rst_n;
  assign o_sample_strobe = strobe_r && rst_n;

  assign o_gi_lock = lock;
  assign o_cfo = freq;
  assign o_sfo = ratio;

`ifndef SYNTHESIS
  a_window_only_locked :
  assert property (@(posedge i_clk) disable iff (!rst_n) o_td_valid |-> $past(lock));
  a_slip_exclusive :
  assert property (@(posedge i_clk) disable iff (!rst_n) !(o_slip_insert && o_slip_skip));
`endif

endmodule
