module tb_zk_sync;

  import zk_build_pkg::*;
  import zk_pkg::*;
  import zk_sync_pkg::*;

  localparam int MAX_SAMPLES = 1 << 20;
  localparam int SPACING_MIN = SYNC_MIN_SPACING;
  localparam int SPACING_SPREAD = 4;
  localparam int MAX_WINDOWS = 4096;
  localparam int PILOT_DELAY = 2;
  localparam int RESAMPLER_DELAY = 2;
  localparam int SETTLE_WINDOWS = 12;
  localparam int LOCK_HYSTERESIS = 4;
  // 1 ppm of the ratio word
  localparam int SFO_TOLERANCE = 4295;
  // width change, one report a window: whole -6, eight narrow reports reading about 10
  // earlier, a real step of -5 seen narrow, eight whole reports of that channel, then a real
  // step of +7 seen whole; the first report after each change is off as from stale pilots
  localparam int WIDTH_REPORTS = 19;
  localparam int WIDTH_STEPS[WIDTH_REPORTS] = '{
      -6, -10, -16, -16, -16, -16, -16, -16, -16, -21,
      -13, -11, -11, -11, -11, -11, -11, -11, -4
  };
  localparam bit WIDTH_NARROW[WIDTH_REPORTS] = '{
      0, 1, 1, 1, 1, 1, 1, 1, 1, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0
  };
  localparam int WIDTH_MOVES[3] = '{-6, -5, 7};

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  logic dp_rst_n;
  logic bb_valid;
  logic signed [SAMPLE_W-1:0] bb_i;
  logic signed [SAMPLE_W-1:0] bb_q;
  logic force_mode_en;
  zk_mode_e force_mode;
  logic force_gi_en;
  zk_gi_e force_gi;
  logic offset_valid;
  logic signed [OFFSET_W-1:0] offset;
  logic cfo_valid;
  logic signed [CFO_IN_W-1:0] cfo_in;
  logic sfo_valid;
  logic signed [SFO_IN_W-1:0] sfo_in;
  logic path_valid;
  logic signed [PATH_W-1:0] first_path;
  logic signed [PATH_W-1:0] last_path;
  logic path_narrow;
  logic td_valid;
  zk_sample_t td_data;
  zk_td_tag_t td_tag;
  logic sample_strobe;
  logic gi_lock;
  zk_mode_e mode;
  zk_gi_e gi;
  logic signed [FREQ_W-1:0] cfo_word;
  logic signed [RATIO_W-1:0] sfo_word;
  logic slip_insert;
  logic slip_skip;
  logic frame_lock;
  logic sp_lock;

  // frame lock (held 1) or SP lock (held 2) of the later stages, which fall with the GI lock
  assign frame_lock = (cfg_held == 1) && gi_lock;
  assign sp_lock = (cfg_held == 2) && gi_lock;

  zk_sync u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_dp_rst_n         (dp_rst_n),
      .i_test_mode        (1'b0),
      .i_bb_valid         (bb_valid),
      .i_bb_i             (bb_i),
      .i_bb_q             (bb_q),
      .i_force_mode_en    (force_mode_en),
      .i_force_mode       (force_mode),
      .i_force_gi_en      (force_gi_en),
      .i_force_gi         (force_gi),
      .i_gi_threshold     (GI_THRESHOLD_RESET),
      .i_lock_hysteresis  (4'(LOCK_HYSTERESIS)),
      .i_frame_lock       (frame_lock),
      .i_sp_lock          (sp_lock),
      .i_impulse_threshold(8'h80),
      .i_move_margin      (MOVE_MARGIN_RESET),
      .i_offset_valid     (offset_valid),
      .i_offset           (offset),
      .i_cfo_valid        (cfo_valid),
      .i_cfo              (cfo_in),
      .i_sfo_valid        (sfo_valid),
      .i_sfo              (sfo_in),
      .i_path_valid       (path_valid),
      .i_first_path       (first_path),
      .i_last_path        (last_path),
      .i_path_narrow      (path_narrow),
      .o_td_valid         (td_valid),
      .o_td_data          (td_data),
      .o_td_tag           (td_tag),
      .o_sample_strobe    (sample_strobe),
      .o_gi_lock          (gi_lock),
      .o_mode             (mode),
      .o_gi               (gi),
      .o_cfo              (cfo_word),
      .o_sfo              (sfo_word),
      .o_slip_insert      (slip_insert),
      .o_slip_skip        (slip_skip)
  );

  // test configuration
  int cfg_samples;
  int cfg_mode;
  int cfg_gi;
  int cfg_n_log2;
  int cfg_guard;
  int cfg_first;
  int cfg_pilot;
  int cfg_force_mode_en;
  int cfg_force_mode;
  int cfg_force_gi_en;
  int cfg_force_gi;
  int cfg_dp_reset_at;
  int cfg_full_reset;
  int cfg_switch_at;
  int cfg_held;
  int cfg_noisy;
  int cfg_wrap;
  int cfg_mode2;
  int cfg_gi2;
  int cfg_impulse_at;
  int cfg_impulse_len;
  int cfg_level_at;
  int cfg_path;
  int cfg_handover_at;
  int cfg_handover;
  int cfg_ppm_x100;
  int cfg_cfo_word;
  int cfg_sfo_word;
  logic [11:0] sample_i[MAX_SAMPLES];
  logic [11:0] sample_q[MAX_SAMPLES];

  task automatic load();
    int fd;
    int value;
    string key;
    fd = $fopen("cfg.txt", "r");
    if (fd == 0) $fatal(1, "cannot open cfg.txt");
    while ($fscanf(
        fd, "%s %d", key, value
    ) == 2) begin
      case (key)
        "samples": cfg_samples = value;
        "mode": cfg_mode = value;
        "gi": cfg_gi = value;
        "n_log2": cfg_n_log2 = value;
        "guard": cfg_guard = value;
        "first": cfg_first = value;
        "pilot": cfg_pilot = value;
        "force_mode_en": cfg_force_mode_en = value;
        "force_mode": cfg_force_mode = value;
        "force_gi_en": cfg_force_gi_en = value;
        "force_gi": cfg_force_gi = value;
        "dp_reset_at": cfg_dp_reset_at = value;
        "full_reset": cfg_full_reset = value;
        "switch_at": cfg_switch_at = value;
        "mode2": cfg_mode2 = value;
        "gi2": cfg_gi2 = value;
        "impulse_at": cfg_impulse_at = value;
        "impulse_len": cfg_impulse_len = value;
        "level_at": cfg_level_at = value;
        "path": cfg_path = value;
        "handover_at": cfg_handover_at = value;
        "handover": cfg_handover = value;
        "held": cfg_held = value;
        "noisy": cfg_noisy = value;
        "wrap": cfg_wrap = value;
        "ppm_x100": cfg_ppm_x100 = value;
        "cfo_word": cfg_cfo_word = value;
        "sfo_word": cfg_sfo_word = value;
        default: $fatal(1, "unknown cfg key %s", key);
      endcase
    end
    $fclose(fd);
    if (cfg_samples <= 0 || cfg_samples > MAX_SAMPLES)
      $fatal(1, "bad sample count %0d", cfg_samples);
    fd = $fopen("samples.txt", "r");
    if (fd == 0) $fatal(1, "cannot open samples.txt");
    for (int k = 0; k < cfg_samples; k++) begin
      if ($fscanf(fd, "%h %h", sample_i[k], sample_q[k]) != 2)
        $fatal(1, "short samples.txt at %0d", k);
    end
    $fclose(fd);
  endtask

  // expected grid of the part of the signal in play
  int exp_mode;
  int exp_gi;
  int exp_n;
  int exp_guard;
  int exp_grid;
  int part_base;
  function automatic void set_part(int part);
    if (part == 0) begin
      exp_mode  = cfg_mode;
      exp_gi    = cfg_gi;
      exp_grid  = cfg_first;
      part_base = 0;
    end else begin
      exp_mode  = cfg_mode2;
      exp_gi    = cfg_gi2;
      exp_grid  = cfg_switch_at;
      part_base = cfg_switch_at;
    end
    exp_n = 1 << (FFT_LOG2_MIN + exp_mode);
    exp_guard = exp_n >> (2 + exp_gi);
  endfunction

  // bookkeeping
  longint cycle;
  int fed;
  int reset_base;
  int out_count;
  int inserts;
  int skips;
  int locks;
  int losses;
  int loss_fed;
  // blocks failed by the lock monitor, watched to show that a noisy case is noisy
  int failed_blocks;
  int failed_run;
  int failed_longest;
  int windows;
  int last_start;
  int last_move;
  int td_since_start;
  int window_out[MAX_WINDOWS];
  int window_impulse[MAX_WINDOWS];
  int window_in_lock[MAX_WINDOWS];
  int lock_window;
  int slip_from_fed;
  int slip_from_net;
  int slip_window;
  int move_sum;
  int moves_seen;
  // accepts at the last period position, and first windows of a lock timed
  int wrap_accepts;
  int timed_windows;
  int moves[$];
  logic in_reset;
  logic first_after_reset;
  logic lock_q;
  logic td_q;
  int pilot_cfo[MAX_WINDOWS];
  int pilot_sfo[MAX_WINDOWS];
  real timing_err_worst;
  int cfo_err_worst;
  int cfo_checks;

  function automatic int wrap(int value, int period);
    int v;
    v = value % period;
    if (v < 0) v += period;
    if (v > period / 2) v -= period;
    return v;
  endfunction

  // input transmit time of recovered sample m since the last reset, while the ratio word is 0
  function automatic real transmit_time(int m);
    return real'(reset_base + m - RESAMPLER_DELAY) * (1.0 + real'(cfg_ppm_x100) * 1.0e-8);
  endfunction


  // bit-true model of the mixer and resampler, written from doc/sync.rst
  localparam longint ONE = 64'h1_0000_0000;
  int model_phase;
  longint model_time;
  longint tap_i[4];
  longint tap_q[4];
  int expect_i[MAX_SAMPLES+MAX_SAMPLES/8];
  int expect_q[MAX_SAMPLES+MAX_SAMPLES/8];
  int expect_count;
  int td_index;
  int compared;

  function automatic longint sat(longint value, longint low, longint high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  function automatic longint round_real(real value);
    return (value >= 0.0) ? longint'($floor(value + 0.5)) : -longint'($floor(-value + 0.5));
  endfunction

  function automatic longint round16(longint value);
    return (value + 32768) >>> 16;
  endfunction

  function automatic longint interpolate(longint x0, longint x1, longint x2, longint x3,
                                         longint mu);
    longint d1, d2, d3, h2, h1, t;
    d3 = -x0 + 3 * x1 - 3 * x2 + x3;
    d2 = 3 * x0 - 6 * x1 + 3 * x2;
    d1 = -2 * x0 - 3 * x1 + 6 * x2 - x3;
    h2 = round16(d3 * mu) + d2;
    h1 = round16(h2 * mu) + d1;
    t  = round16(h1 * mu);
    return sat(x1 + round16(t * 10923), -2048, 2047);
  endfunction

  function automatic void model_reset();
    model_phase = 0;
    model_time  = ONE;
    for (int k = 0; k < 4; k++) begin
      tap_i[k] = 0;
      tap_q[k] = 0;
    end
    expect_count = 0;
  endfunction

  function automatic void model_input(longint xi, longint xq, int freq, int ratio);
    int  u;
    real angle;
    longint w_re, w_im, v_re, v_im;
    u = ((model_phase + 1024) >> 11) & 8191;
    angle = 2.0 * 3.141592653589793 * real'(u) / 8192.0;
    w_re = round_real(16384.0 * $cos(angle));
    w_im = -round_real(16384.0 * $sin(angle));
    v_re = xi * w_re - xq * w_im;
    v_im = xi * w_im + xq * w_re;
    model_phase = (model_phase + freq) & 24'hFFFFFF;
    for (int k = 0; k < 3; k++) begin
      tap_i[k] = tap_i[k+1];
      tap_q[k] = tap_q[k+1];
    end
    tap_i[3] = sat((v_re + 8192) >>> 14, -2048, 2047);
    tap_q[3] = sat((v_im + 8192) >>> 14, -2048, 2047);
    model_time -= ONE;
    while (model_time < ONE) begin
      longint mu;
      mu = (model_time >> 16) & 16'hFFFF;
      expect_i[expect_count] = int'(interpolate(tap_i[0], tap_i[1], tap_i[2], tap_i[3], mu));
      expect_q[expect_count] = int'(interpolate(tap_q[0], tap_q[1], tap_q[2], tap_q[3], mu));
      expect_count++;
      model_time += ONE + longint'(ratio);
    end
  endfunction

  // recovered sample index of the first presented sample after a lock
  function automatic int find_index(int i_value, int q_value);
    int found;
    found = -1;
    for (int m = out_count - 4; m < out_count + 1; m++) begin
      if (m >= 0 && m < expect_count && expect_i[m] == i_value && expect_q[m] == q_value) begin
        if (found >= 0) $fatal(1, "presented sample matches two model samples");
        found = m;
      end
    end
    if (found < 0)
      $fatal(
          1,
          "first presented sample %0d,%0d matches no model sample near %0d",
          i_value,
          q_value,
          out_count
      );
    return found;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !dp_rst_n) begin
      model_reset();
    end else if (bb_valid) begin
      model_input(longint'(bb_i), longint'(bb_q), int'(cfo_word), int'(sfo_word));
    end
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > longint'(cfg_samples) * (SPACING_MIN + SPACING_SPREAD + 2) + 400000) begin
        $fatal(1, "watchdog: %0d cycles", cycle);
      end
    end
  end

  // output monitor
  always @(posedge clk) begin
    if (rst_n && dp_rst_n && !in_reset) begin
      if (sample_strobe) out_count++;
      if (slip_insert) inserts++;
      if (slip_skip) skips++;
      if (td_valid && !lock_q) $fatal(1, "sample presented without lock");
      if (out_count > 0 && cfg_force_mode_en != 0 && mode != zk_mode_e'(cfg_force_mode)) begin
        $fatal(1, "mode %0d shown against the forced mode %0d", mode, cfg_force_mode);
      end
      if (out_count > 0 && cfg_force_gi_en != 0 && gi != zk_gi_e'(cfg_force_gi)) begin
        $fatal(1, "GI %0d shown against the forced GI %0d", gi, cfg_force_gi);
      end
      if (gi_lock && !lock_q) begin
        locks++;
        lock_window = windows;
        if (cfg_switch_at >= 0 && reset_base + out_count > cfg_switch_at + exp_n) set_part(1);
        if (int'(mode) != exp_mode || int'(gi) != exp_gi) begin
          $fatal(1, "locked to mode %0d GI %0d, expected mode %0d GI %0d", mode, gi, exp_mode,
                 exp_gi);
        end
        $display("lock %0d at input %0d: mode %0d GI %0d", locks, fed, int'(mode) + 1, int'(gi));
      end
      // the accepted peak position, which the wrap case places at the period's last sample
      if (u_dut.u_search.o_accept) begin
        $display("accepted peak at position %0d of period %0d", int'(u_dut.u_search.pos_b_r),
                 int'(u_dut.u_search.o_period));
        if (int'(u_dut.u_search.pos_b_r) == int'(u_dut.u_search.o_period) - 1) wrap_accepts++;
      end
      if (u_dut.u_search.end_b_r && gi_lock) begin
        if (!u_dut.u_search.good_b_r) begin
          failed_blocks++;
          failed_run++;
          if (failed_run > failed_longest) failed_longest = failed_run;
        end else begin
          failed_run = 0;
        end
      end
      if (!gi_lock && lock_q) begin
        losses++;
        if (losses == 1) loss_fed = fed;
        $display("lock lost at input %0d", fed);
      end
      if (td_valid) begin
        if (!td_q) begin
          td_index = find_index(int'(td_data.i), int'(td_data.q));
        end else begin
          td_index++;
        end
        if (int'(td_data.i) != expect_i[td_index] || int'(td_data.q) != expect_q[td_index]) begin
          $fatal(1, "recovered sample %0d is %0d,%0d, model %0d,%0d", td_index, td_data.i,
                 td_data.q, expect_i[td_index], expect_q[td_index]);
        end
        compared++;
        td_since_start++;
        if (td_tag.impulse && windows > 0) window_impulse[windows-1] = 1;
        if (td_tag.symbol_start) check_start();
      end
      lock_q <= gi_lock;
      td_q   <= td_valid ? 1'b1 : (gi_lock ? td_q : 1'b0);
    end else begin
      lock_q <= 1'b0;
      td_q   <= 1'b0;
      if (td_valid || sample_strobe) $fatal(1, "sample presented in reset");
    end
  end

  // the loss must come within (Lf + 1) K L samples of the change, plus the resampler delay and
  // two samples of pipeline
  task automatic check_loss_bound();
    int length;
    int periods;
    int limit;
    int bound;
    length = (1 << cfg_n_log2) + cfg_guard;
    if (!SMALL_BUILD) periods = 1;
    else if (cfg_guard <= (1 << SHORT_GUARD_LOG2)) periods = 1 << AVERAGE_LOG2;
    else periods = 1 << AVERAGE_LONG_LOG2;
    limit = LOCK_HYSTERESIS << ((cfg_held != 0) ? SCORE_HELD_LOG2 : SCORE_LIMIT_LOG2);
    bound = (limit + 1) * periods * length + RESAMPLER_DELAY + 2;
    if (loss_fed - cfg_switch_at > bound) begin
      $fatal(1, "loss %0d samples after the change, bound %0d", loss_fed - cfg_switch_at, bound);
    end
    $display("loss %0d samples after the change, bound %0d (limit %0d blocks of %0d periods)",
             loss_fed - cfg_switch_at, bound, limit, periods);
  endtask

  task automatic check_start();
    int  spacing;
    real err;
    int  idx;
    if (windows >= MAX_WINDOWS) $fatal(1, "too many windows");
    idx = windows;
    window_out[idx] = td_index;
    window_in_lock[idx] = locks;
    window_impulse[idx] = td_tag.impulse ? 1 : 0;
    if (idx > 0 && window_in_lock[idx-1] == locks) begin
      spacing = window_out[idx] - window_out[idx-1];
      if (spacing != exp_n + exp_guard + int'(td_tag.window_move)) begin
        $fatal(1, "window %0d spacing %0d, expected %0d + move %0d", idx, spacing,
               exp_n + exp_guard, td_tag.window_move);
      end
      if (td_since_start != spacing) begin
        $fatal(1, "window %0d: %0d samples presented for spacing %0d", idx, td_since_start,
               spacing);
      end
    end
    if (td_tag.window_move != 0) begin
      moves_seen++;
      move_sum += int'(td_tag.window_move);
      moves.push_back(int'(td_tag.window_move));
      $display("window %0d moved by %0d", idx, int'(td_tag.window_move));
    end
    td_since_start = 0;
    // first window of a lock, coarse timing
    if (idx == lock_window) begin
      err = transmit_time(window_out[idx]) - real'(exp_grid + exp_guard - exp_guard / 8);
      err = real'(wrap(int'(err), exp_n + exp_guard)) + (err - real'(int'(err)));
      $display("first window at recovered sample %0d, timing error %0.2f samples", window_out[idx],
               err);
      if (err < -real'(exp_guard / 4 + 2) || err > real'(exp_guard / 4 + 2)) begin
        $fatal(1, "coarse timing error %0.2f beyond +-%0d", err, exp_guard / 4 + 2);
      end
      if ((err < 0 ? -err : err) > timing_err_worst) timing_err_worst = (err < 0 ? -err : err);
      timed_windows++;
    end
    // fractional offset before any pilot estimate
    if (idx == lock_window + 1) begin
      int tolerance;
      int diff;
      tolerance = (1 << (24 - FFT_LOG2_MIN - exp_mode)) / 20;
      diff = int'(cfo_word) - cfg_cfo_word;
      $display("acquired CFO word %0d, true %0d, error %0d (tolerance %0d)", cfo_word,
               cfg_cfo_word, diff, tolerance);
      if (diff > tolerance || diff < -tolerance) $fatal(1, "CFO acquisition error %0d", diff);
      cfo_checks++;
      if ((diff < 0 ? -diff : diff) > cfo_err_worst) cfo_err_worst = (diff < 0 ? -diff : diff);
    end
    // bench model of zk_pilot from the true offsets
    pilot_cfo[idx] = cfg_cfo_word - int'(cfo_word);
    pilot_sfo[idx] = cfg_sfo_word - int'(sfo_word);
    if (cfg_pilot != 0 && idx - PILOT_DELAY >= lock_window) begin
      fork
        send_pilot(idx - PILOT_DELAY);
      join_none
    end
    if (cfg_path != 0) begin
      fork
        send_path(idx - lock_window);
      join_none
    end
    if (cfg_pilot != 0 && idx == lock_window + SETTLE_WINDOWS) begin
      slip_window   = idx;
      slip_from_fed = fed;
      slip_from_net = inserts - skips;
    end
    windows++;
  endtask

  task automatic send_pilot(int idx);
    repeat (100) @(posedge clk);
    cfo_in <= CFO_IN_W'((pilot_cfo[idx] > 32767) ? 32767 : (pilot_cfo[idx] < -32768) ? -32768 :
                        pilot_cfo[idx]);
    sfo_in <= SFO_IN_W'(pilot_sfo[idx]);
    cfo_valid <= 1'b1;
    sfo_valid <= 1'b1;
    @(posedge clk);
    cfo_valid <= 1'b0;
    sfo_valid <= 1'b0;
  endtask

  // path reports on the fixed grid: +6, the same again, then -10 from the nominal position;
  // for a handover one report a window, the first path late once zk_chest's four-symbol time
  // interpolation and its job have seen only the later signal
  task automatic send_path(int rel);
    int p;
    logic narrow;
    narrow = 1'b0;
    if (cfg_path == 3) begin
      if (rel < 3 || rel >= 3 + WIDTH_REPORTS) return;
      p = exp_guard / 8 + WIDTH_STEPS[rel-3];
      narrow = WIDTH_NARROW[rel-3];
    end else if (cfg_path == 2) begin
      if (rel < 2) return;
      p = exp_guard / 8;
      if (fed > cfg_handover_at + 6 * (exp_n + exp_guard)) p += cfg_handover;
    end else begin
      if (rel != 3 && rel != 6 && rel != 9) return;
      p = exp_guard / 8 + ((rel == 9) ? -10 : 6);
    end
    repeat (100) @(posedge clk);
    first_path  <= PATH_W'(p);
    last_path   <= PATH_W'(p);
    path_narrow <= narrow;
    path_valid  <= 1'b1;
    @(posedge clk);
    path_valid <= 1'b0;
  endtask

  // driver
  task automatic feed(int k);
    if (!first_after_reset) begin
      repeat (SPACING_MIN - 1 + int'($urandom_range(SPACING_SPREAD - 1, 0))) @(posedge clk);
    end
    first_after_reset = 1'b0;
    bb_i <= sample_i[k];
    bb_q <= sample_q[k];
    bb_valid <= 1'b1;
    @(posedge clk);
    bb_valid <= 1'b0;
    fed++;
  endtask

  task automatic datapath_reset();
    in_reset = 1'b1;
    dp_rst_n <= 1'b0;
    if (cfg_full_reset != 0) rst_n <= 1'b0;
    repeat (37) @(posedge clk);
    // a sample offered during the reset is ignored
    bb_valid <= 1'b1;
    @(posedge clk);
    bb_valid <= 1'b0;
    repeat (20) @(posedge clk);
    if (gi_lock) $fatal(1, "lock held through the datapath reset");
    rst_n <= 1'b1;
    dp_rst_n <= 1'b1;
    // the next sample comes in the first cycle after the reset
    first_after_reset = 1'b1;
    out_count = 0;
    inserts = 0;
    skips = 0;
    reset_base = fed;
    in_reset = 1'b0;
  endtask

  initial begin
    rst_n = 1'b0;
    dp_rst_n = 1'b0;
    bb_valid = 1'b0;
    bb_i = '0;
    bb_q = '0;
    offset_valid = 1'b0;
    offset = '0;
    cfo_valid = 1'b0;
    cfo_in = '0;
    sfo_valid = 1'b0;
    sfo_in = '0;
    path_valid = 1'b0;
    path_narrow = 1'b0;
    first_path = '0;
    last_path = '0;
    fed = 0;
    reset_base = 0;
    out_count = 0;
    inserts = 0;
    skips = 0;
    locks = 0;
    losses = 0;
    windows = 0;
    lock_window = -1;
    slip_window = -1;
    move_sum = 0;
    moves_seen = 0;
    td_since_start = 0;
    compared = 0;
    td_q = 1'b0;
    in_reset = 1'b0;
    first_after_reset = 1'b0;
    timing_err_worst = 0.0;
    wrap_accepts = 0;
    timed_windows = 0;
    cfo_err_worst = 0;
    cfo_checks = 0;
    load();
    set_part(0);
    force_mode_en = cfg_force_mode_en != 0;
    force_mode = zk_mode_e'(cfg_force_mode);
    force_gi_en = cfg_force_gi_en != 0;
    force_gi = zk_gi_e'(cfg_force_gi);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    dp_rst_n <= 1'b1;

    for (int k = 0; k < cfg_samples; k++) begin
      if (k == cfg_dp_reset_at) begin
        if (locks != 1) $fatal(1, "not locked before the datapath reset");
        datapath_reset();
        lock_window = -1;
      end
      feed(k);
    end
    repeat (400) @(posedge clk);

    // results
    if (locks == 0) $fatal(1, "never locked");
    if (cfo_checks != locks) $fatal(1, "%0d locks but %0d CFO checks", locks, cfo_checks);
    if (cfg_dp_reset_at >= 0 && locks != 2)
      $fatal(1, "%0d locks, expected a re-lock after reset", locks);
    if (cfg_switch_at >= 0) begin
      if (losses == 0) $fatal(1, "lock not lost after the signal changed");
      if (exp_mode != cfg_mode2) $fatal(1, "no lock on the second signal");
      check_loss_bound();
    end else if (losses != 0) begin
      $fatal(1, "lock lost %0d times", losses);
    end
    $display("lock monitor: %0d failed blocks, at most %0d in a row", failed_blocks,
             failed_longest);
    if (cfg_noisy != 0 && failed_longest < 4) begin
      $fatal(1, "noisy case fails at most %0d blocks in a row, so it does not load the score",
             failed_longest);
    end
    if (cfg_pilot != 0) check_tracking();
    if (cfg_path == 3) begin
      // a change of profile width alone moves nothing, a step of the paths moves as before
      if (moves.size() != 3 || moves[0] != WIDTH_MOVES[0] || moves[1] != WIDTH_MOVES[1] ||
          moves[2] != WIDTH_MOVES[2]) begin
        $fatal(1, "width change: %0d moves, expected %0d, %0d and %0d", moves.size(),
               WIDTH_MOVES[0], WIDTH_MOVES[1], WIDTH_MOVES[2]);
      end
      $display("width change: moves %0d, %0d and %0d, none at a change of width", moves[0],
               moves[1], moves[2]);
    end else if (cfg_path == 2) begin
      // the move is limited to G/8, so the window then starts inside the later guard interval
      if (moves_seen != 1 || move_sum != exp_guard / 8) begin
        $fatal(1, "handover: %0d window moves, sum %0d, expected one of %0d", moves_seen,
               move_sum, exp_guard / 8);
      end
      $display("handover: one window move of %0d, lock held", move_sum);
    end else if (cfg_path != 0) begin
      if (moves_seen != 2 || move_sum != -10) begin
        $fatal(1, "window moves: %0d seen, sum %0d, expected 2 and -10", moves_seen, move_sum);
      end
    end
    if (cfg_wrap != 0) begin
      if (wrap_accepts == 0) $fatal(1, "no lock accepted a peak at the last period position");
      if (timed_windows != locks) begin
        $fatal(1, "%0d locks but %0d first windows timed", locks, timed_windows);
      end
    end
    if (cfg_impulse_at >= 0) check_impulse();
    if (cfg_level_at >= 0) check_level();
    if (compared == 0) $fatal(1, "no recovered sample compared with the model");
    $display("%0d recovered samples equal the model", compared);
    $display("windows %0d, worst timing error %0.2f, worst CFO error %0d", windows,
             timing_err_worst, cfo_err_worst);
    $display("TEST PASSED");
    $finish;
  end

  task automatic check_tracking();
    int  ratio_diff;
    int  freq_diff;
    int  freq_tolerance;
    real expected;
    int  net;
    ratio_diff = int'(sfo_word) - cfg_sfo_word;
    freq_diff = int'(cfo_word) - cfg_cfo_word;
    freq_tolerance = (1 << (24 - FFT_LOG2_MIN - exp_mode)) / 200;
    $display("ratio word %0d, true %0d; frequency word %0d, true %0d", sfo_word, cfg_sfo_word,
             cfo_word, cfg_cfo_word);
    if (ratio_diff > SFO_TOLERANCE || ratio_diff < -SFO_TOLERANCE) begin
      $fatal(1, "ratio word off by %0d", ratio_diff);
    end
    if (freq_diff > freq_tolerance || freq_diff < -freq_tolerance) begin
      $fatal(1, "frequency word off by %0d (tolerance %0d)", freq_diff, freq_tolerance);
    end
    if (slip_window < 0) $fatal(1, "too few windows to count slips");
    net = inserts - skips - slip_from_net;
    expected = real'(fed - slip_from_fed) * real'(cfg_ppm_x100) * 1.0e-8;
    $display(
        "window slips after window %0d: %0d inserted, %0d skipped in all; net %0d since, expected %0.2f",
        slip_window, inserts, skips, net, expected);
    if (real'(net) > expected + 2.0 || real'(net) < expected - 2.0)
      $fatal(1, "slip count %0d", net);
    if ((net < 0 ? -net : net) < 5) $fatal(1, "too few slips to show tracking");
  endtask

  // a lasting level step is flagged, then learned after RELEARN_BLOCKS blocks
  task automatic check_level();
    int after;
    int late;
    after = 0;
    late  = 0;
    for (int w = 0; w < windows; w++) begin
      real start;
      start = transmit_time(window_out[w]);
      if (start >= real'(cfg_level_at) && window_impulse[w] != 0) after++;
      if (start > real'(cfg_level_at + RELEARN_BLOCKS * 64 + exp_n + exp_guard)) begin
        late++;
        if (window_impulse[w] != 0) $fatal(1, "window %0d still flagged after the level step", w);
      end
    end
    if (after == 0) $fatal(1, "the level step flagged no window");
    if (late < 3) $fatal(1, "only %0d windows after the average relearned", late);
    $display("level step: %0d windows flagged, %0d clean windows after relearning", after, late);
  endtask

  task automatic check_impulse();
    int hit;
    int spurious;
    hit = -1;
    spurious = 0;
    for (int w = 0; w < windows; w++) begin
      real start;
      start = transmit_time(window_out[w]);
      if (start <= real'(cfg_impulse_at) && start + real'(exp_n) >= real'(cfg_impulse_at + cfg_impulse_len)) begin
        hit = w;
      end else if (window_impulse[w] != 0 &&
                   (start + real'(exp_n) < real'(cfg_impulse_at) ||
                    start > real'(cfg_impulse_at + cfg_impulse_len + 64))) begin
        spurious++;
      end
    end
    if (hit < 0) $fatal(1, "no window holds the burst");
    if (window_impulse[hit] == 0) $fatal(1, "window %0d holds the burst but is not flagged", hit);
    if (spurious != 0) $fatal(1, "%0d windows flagged away from the burst", spurious);
    $display("burst flagged on window %0d", hit);
  endtask

  // cover points
  covergroup cg_mode_gi;
    mode_at_lock: coverpoint mode {bins value[] = {MODE_1, MODE_2, MODE_3};}
    gi_at_lock: coverpoint gi {bins value[] = {GI_1_4, GI_1_8, GI_1_16, GI_1_32};}
    mode_gi: cross mode_at_lock, gi_at_lock;
  endgroup

  cg_mode_gi mode_gi_cover = new;

  always @(posedge clk) begin
    if (rst_n && dp_rst_n && gi_lock && td_valid && td_tag.symbol_start) mode_gi_cover.sample();
  end

  zk_reset_cover u_reset_cover (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_dp_rst_n(dp_rst_n),
      .i_traffic (bb_valid)
  );

endmodule
