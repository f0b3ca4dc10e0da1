module tb_zk_fft;

  import zk_build_pkg::*;
  import zk_pkg::*;
  import zk_fft_pkg::*;

  localparam int WATCHDOG = 4_000_000;
  localparam int MAX_WINDOWS = 10;
  localparam int MAX_N = 1 << FFT_LOG2_MAX;
  localparam int MAX_JOBS = 10;
  localparam int MAX_JOB_N = MAX_N / 4;
  localparam real SQNR_MIN_DB = 55.0;
  // a pruned symbol may not lose precision against the whole transform on the same carriers
  localparam real PRUNE_LOSS_MAX_DB = 0.5;

  // 20% of a GI 1/32 symbol for the symbol, 25% for the symbol and one job
  function automatic int symbol_clocks(int mode);
    return (1 << (10 + mode)) * 48 * 33 / 32;
  endfunction

  // limits rounded to the nearest clock
  function automatic int limit_clocks(int mode, int percent);
    return (symbol_clocks(mode) * percent + 50) / 100;
  endfunction

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  logic dp_rst_n;
  logic enable;
  zk_mode_e mode;
  logic prune_cfg;
  logic [FFT_MARGIN_W-1:0] margin_cfg;
  logic td_valid;
  zk_sample_t td_data;
  zk_td_tag_t td_tag;
  logic fd_valid;
  logic fd_ready;
  zk_cplx_t fd_data;
  zk_tag_t fd_tag;
  zk_fft_exp_t fd_exp;
  logic signed [SAMPLE_W:0] fd_move;
  logic job_valid;
  logic job_ready;
  zk_cplx_t job_data;
  logic job_narrow;
  logic prof_valid;
  logic prof_ready;
  zk_cplx_t prof_data;
  zk_fft_exp_t prof_exp;
  logic prof_last;
  logic overrun;
  logic busy;

  zk_fft u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_dp_rst_n    (dp_rst_n),
      .i_test_mode   (1'b0),
      .i_enable      (enable),
      .i_mode        (mode),
      .i_prune       (prune_cfg),
      .i_prune_margin(margin_cfg),
      .i_td_valid    (td_valid),
      .i_td_data     (td_data),
      .i_td_tag      (td_tag),
      .o_fd_valid    (fd_valid),
      .i_fd_ready    (fd_ready),
      .o_fd_data     (fd_data),
      .o_fd_tag      (fd_tag),
      .o_fd_exp      (fd_exp),
      .o_fd_move     (fd_move),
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
      .o_busy        (busy)
  );

  // scenario
  int windows;
  int spacing;
  int gap;
  int ready_pct;
  int prune;
  int margin;
  int scramble_prune;
  int idle_check;
  int job_after_readout;
  int check_busy;
  int stall_symbol;
  int stall_clocks;
  int expect_overruns;
  int reset_at;
  int reset_len;
  int reset_kind;
  int jobs;
  int narrow_jobs;
  int job_valid_pct;
  int prof_ready_pct;
  int equal_windows;
  int disable_at;
  int disable_len;
  int job_lead;

  int win_mode[MAX_WINDOWS];
  int win_impulse[MAX_WINDOWS];
  int win_move[MAX_WINDOWS];
  int win_prune[MAX_WINDOWS];
  int win_size[MAX_WINDOWS];
  int win_i[MAX_WINDOWS][MAX_N];
  int win_q[MAX_WINDOWS][MAX_N];
  int exp_first[MAX_WINDOWS];
  int exp_count[MAX_WINDOWS];
  real exp_whole_sqnr[MAX_WINDOWS];
  real exp_re[MAX_WINDOWS][CARRIERS_MAX];
  real exp_im[MAX_WINDOWS][CARRIERS_MAX];
  int bit_exp[MAX_WINDOWS];
  int bit_re[MAX_WINDOWS][CARRIERS_MAX];
  int bit_im[MAX_WINDOWS][CARRIERS_MAX];
  int jbit_exp[MAX_JOBS];
  int jbit_re[MAX_JOBS][MAX_JOB_N];
  int jbit_im[MAX_JOBS][MAX_JOB_N];
  int job_mode[MAX_JOBS];
  int job_size[MAX_JOBS];
  int job_is_narrow[MAX_JOBS];
  int job_re[MAX_JOBS][MAX_JOB_N];
  int job_im[MAX_JOBS][MAX_JOB_N];
  real jexp_re[MAX_JOBS][MAX_JOB_N];
  real jexp_im[MAX_JOBS][MAX_JOB_N];

  task automatic open_file(output int fd, input string name);
    fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", name);
  endtask

  task automatic read_files();
    int fd;
    int got;
    string key;
    int value;
    open_file(fd, "scenario.txt");
    forever begin
      got = $fscanf(fd, "%s %d\n", key, value);
      if (got != 2) $fatal(1, "scenario.txt: unparsed line");
      case (key)
        "windows": windows = value;
        "spacing": spacing = value;
        "gap": gap = value;
        "ready_pct": ready_pct = value;
        "prune": prune = value;
        "margin": margin = value;
        "scramble_prune": scramble_prune = value;
        "idle_check": idle_check = value;
        "job_after_readout": job_after_readout = value;
        "check_busy": check_busy = value;
        "stall_symbol": stall_symbol = value;
        "stall_clocks": stall_clocks = value;
        "expect_overruns": expect_overruns = value;
        "reset_at": reset_at = value;
        "reset_len": reset_len = value;
        "reset_kind": reset_kind = value;
        "jobs": jobs = value;
        "job_narrow": narrow_jobs = value;
        "job_valid_pct": job_valid_pct = value;
        "prof_ready_pct": prof_ready_pct = value;
        "equal_windows": equal_windows = value;
        "disable_at": disable_at = value;
        "disable_len": disable_len = value;
        "job_lead": job_lead = value;
        "end": break;
        default: $fatal(1, "scenario.txt: unknown key %s", key);
      endcase
    end
    $fclose(fd);
    if (windows > MAX_WINDOWS || jobs > MAX_JOBS) $fatal(1, "scenario too large");

    open_file(fd, "windows.txt");
    for (int w = 0; w < windows; w++) begin
      if ($fscanf(fd, "%d %d %d %d\n", win_mode[w], win_impulse[w], win_move[w], win_prune[w]) != 4)
        $fatal(1, "windows.txt: header %0d", w);
      win_size[w] = 1 << (FFT_LOG2_MIN - 1 + win_mode[w]);
      for (int n = 0; n < win_size[w]; n++) begin
        if ($fscanf(fd, "%d %d\n", win_i[w][n], win_q[w][n]) != 2)
          $fatal(1, "windows.txt: sample %0d of %0d", n, w);
      end
    end
    $fclose(fd);

    open_file(fd, "expect.txt");
    for (int w = 0; w < windows; w++) begin
      if ($fscanf(fd, "%d %d %f\n", exp_first[w], exp_count[w], exp_whole_sqnr[w]) != 3)
        $fatal(1, "expect.txt: header");
      for (int c = 0; c < exp_count[w]; c++) begin
        if ($fscanf(fd, "%f %f\n", exp_re[w][c], exp_im[w][c]) != 2) $fatal(1, "expect.txt: value");
      end
    end
    $fclose(fd);

    open_file(fd, "bittrue.txt");
    for (int w = 0; w < windows; w++) begin
      if ($fscanf(fd, "%d\n", bit_exp[w]) != 1) $fatal(1, "bittrue.txt: header");
      for (int c = 0; c < exp_count[w]; c++) begin
        if ($fscanf(fd, "%d %d\n", bit_re[w][c], bit_im[w][c]) != 2)
          $fatal(1, "bittrue.txt: value");
      end
    end
    $fclose(fd);

    open_file(fd, "jobs.txt");
    for (int j = 0; j < jobs; j++) begin
      if ($fscanf(fd, "%d %d %d\n", job_mode[j], job_size[j], job_is_narrow[j]) != 3)
        $fatal(1, "jobs.txt: header");
      for (int n = 0; n < job_size[j]; n++) begin
        if ($fscanf(fd, "%d %d\n", job_re[j][n], job_im[j][n]) != 2) $fatal(1, "jobs.txt: value");
      end
    end
    $fclose(fd);

    open_file(fd, "jobs_expect.txt");
    for (int j = 0; j < jobs; j++) begin
      if ($fscanf(fd, "%d\n", value) != 1 || value != job_size[j])
        $fatal(1, "jobs_expect.txt: header");
      for (int n = 0; n < job_size[j]; n++) begin
        if ($fscanf(fd, "%f %f\n", jexp_re[j][n], jexp_im[j][n]) != 2)
          $fatal(1, "jobs_expect.txt: value");
      end
    end
    $fclose(fd);

    open_file(fd, "jobs_bittrue.txt");
    for (int j = 0; j < jobs; j++) begin
      if ($fscanf(fd, "%d\n", jbit_exp[j]) != 1) $fatal(1, "jobs_bittrue.txt: header");
      for (int n = 0; n < job_size[j]; n++) begin
        if ($fscanf(fd, "%d %d\n", jbit_re[j][n], jbit_im[j][n]) != 2)
          $fatal(1, "jobs_bittrue.txt: value");
      end
    end
    $fclose(fd);
  endtask

  // clock count and resets
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic in_reset;
  assign in_reset = !rst_n || !dp_rst_n;

  // expected symbols
  int pending[$];
  int completed_last;
  int overruns = 0;
  int symbols_done = 0;
  int symbols_expected = 0;
  int jobs_started = 0;
  int jobs_done = 0;
  bit driver_done = 0;
  bit stalling = 0;
  int reset_events = 0;
  int bit_checked = 0;

  // window driver
  int td_window = 0;
  bit td_last = 0;

  task automatic drive_idle();
    td_valid <= 1'b0;
    td_last  <= 1'b0;
    td_tag   <= '0;
    td_data  <= '0;
  endtask

  // inputs change just after a rising edge, outputs are sampled at the falling edge
  task automatic send_window(input int w, input int pace, output bit completed);
    completed = 0;
    if (job_lead >= 0 && w > 0) late_job(w, pace);
    for (int n = 0; n < win_size[w]; n++) begin
      if (in_reset || !enable) return;
      td_valid <= 1'b1;
      td_window <= w;
      td_last <= (n == win_size[w] - 1);
      td_data.i <= SAMPLE_W'(win_i[w][n]);
      td_data.q <= SAMPLE_W'(win_q[w][n]);
      td_tag.symbol_start <= (n == 0);
      td_tag.impulse <= (n == 17) && (win_impulse[w] != 0);
      td_tag.window_move <= (n == 0) ? (SAMPLE_W + 1)'(win_move[w]) : (SAMPLE_W + 1)'($urandom);
      @(posedge clk);
      drive_idle();
      // the prune setting counts only at the first sample
      if (n == 0 && scramble_prune != 0) begin
        prune_cfg  <= 1'($urandom);
        margin_cfg <= FFT_MARGIN_W'($urandom);
      end
      if (n == win_size[w] - 1) begin
        completed = 1;
        completed_last = w;
        pending.push_back(w);
        symbols_expected++;
      end
      for (int s = 1; s < pace; s++) begin
        if (in_reset || (!enable && n < win_size[w] - 1)) return;
        @(posedge clk);
      end
    end
  endtask

  // random samples, with a window start every start_every samples when that is not zero
  task automatic send_samples(input int count, input int pace, input int start_every);
    for (int n = 0; n < count; n++) begin
      if (in_reset) return;
      td_valid <= 1'b1;
      td_data.i <= SAMPLE_W'($urandom);
      td_data.q <= SAMPLE_W'($urandom);
      td_tag <= '0;
      td_tag.symbol_start <= (start_every != 0) && (n % start_every == 0);
      @(posedge clk);
      drive_idle();
      repeat (pace - 1) @(posedge clk);
    end
  endtask

  // guard samples carry no window start and must be ignored
  task automatic send_guard(input int pace);
    send_samples(gap, pace, 0);
  endtask

  initial begin
    bit completed;
    int pace;
    read_files();
    rst_n = 1'b0;
    dp_rst_n = 1'b0;
    enable = 1'b1;
    prune_cfg = 1'b0;
    margin_cfg = FFT_MARGIN_W'(margin);
    mode = zk_mode_e'(win_mode[0] - 1);
    td_valid = 1'b0;
    td_tag = '0;
    td_data = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    dp_rst_n <= 1'b1;
    @(posedge clk);
    for (int w = 0; w < windows; w++) begin
      pace = (equal_windows != 0) ? spacing * MAX_N / win_size[w] : spacing;
      mode <= zk_mode_e'(win_mode[w] - 1);
      prune_cfg <= win_prune[w] != 0;
      margin_cfg <= FFT_MARGIN_W'(margin);
      if (in_reset) begin
        wait (!in_reset);
        // the next window starts in the first cycle after the reset
        if (in_reset) $fatal(1, "reset asserted twice");
      end
      if (!enable) wait (enable);
      send_window(w, pace, completed);
      if (completed) begin
        send_guard(pace);
      end else begin
        $display("window %0d cut by %s at cycle %0d", w, in_reset ? "reset" : "disable", cycle);
        drive_idle();
      end
    end
    driver_done = 1;
  end

  // reset under traffic
  initial begin
    wait (reset_at > 0);
    while (cycle < longint'(reset_at)) @(posedge clk);
    if (reset_kind == 0) dp_rst_n <= 1'b0;
    else rst_n <= 1'b0;
    @(negedge clk);
    reset_events++;
    $display("reset (%s) asserted at cycle %0d, %0d symbols pending dropped",
             reset_kind == 0 ? "datapath" : "full", cycle, pending.size());
    symbols_expected -= pending.size();
    pending.delete();
    repeat (reset_len) @(posedge clk);
    dp_rst_n <= 1'b1;
    rst_n <= 1'b1;
  end

  // disable in the middle of a window
  initial begin
    wait (disable_at > 0);
    while (cycle < longint'(disable_at)) @(posedge clk);
    enable <= 1'b0;
    $display("enable low at cycle %0d", cycle);
    repeat (disable_len) @(posedge clk);
    enable <= 1'b1;
  end

  // overrun drops the window that has just completed
  always @(negedge clk) begin
    if (!in_reset && overrun) begin
      if (pending.size() == 0 || pending[$] != completed_last)
        $fatal(
            1,
            "overrun at cycle %0d with no newly completed window (pending %0d)",
            cycle,
            pending.size()
        );
      $display("overrun at cycle %0d drops window %0d", cycle, completed_last);
      void'(pending.pop_back());
      symbols_expected--;
      overruns++;
    end
  end

  // output ready
  always @(posedge clk) begin
    fd_ready   <= !stalling && ($urandom_range(0, 99) < ready_pct);
    prof_ready <= $urandom_range(0, 99) < prof_ready_pct;
  end

  // symbol monitor
  int carrier_count = 0;
  int current = -1;
  real signal_power;
  real error_power;
  real min_sqnr[4] = '{1000.0, 1000.0, 1000.0, 1000.0};
  int symbol_exp;
  int last_symbol_mode = 0;
  int max_busy[4] = '{0, 0, 0, 0};
  int max_busy_job[4] = '{0, 0, 0, 0};
  int max_busy_job_alone[4] = '{0, 0, 0, 0};
  bit symbol_in_run = 0;
  bit job_in_run = 0;
  int last_job_mode = 0;

  always @(negedge clk) begin
    if (in_reset) begin
      if (fd_valid || prof_valid || job_ready) $fatal(1, "transfer offered during reset");
      carrier_count = 0;
      current = -1;
    end else if (fd_valid && fd_ready) begin
      real scale;
      real diff_re;
      real diff_im;
      int  w;
      if (carrier_count == 0) begin
        if (pending.size() == 0) $fatal(1, "symbol output with no completed window");
        current = pending[0];
        symbol_exp = int'(fd_exp);
        signal_power = 0.0;
        error_power = 0.0;
        if (current == stall_symbol) begin
          fork
            begin
              stalling = 1;
              repeat (stall_clocks) @(posedge clk);
              stalling = 0;
            end
          join_none
        end
        if (job_after_readout == 0 && job_lead < 0) start_job();
      end
      w = current;
      if (fd_tag.carrier != zk_carrier_t'(exp_first[w] + carrier_count))
        $fatal(
            1,
            "window %0d: carrier %0d, expected %0d",
            w,
            fd_tag.carrier,
            exp_first[w] + carrier_count
        );
      if (fd_tag.symbol_start != (carrier_count == 0))
        $fatal(1, "window %0d: symbol_start wrong", w);
      if (fd_tag.impulse != (win_impulse[w] != 0)) $fatal(1, "window %0d: impulse flag wrong", w);
      if (fd_tag.frame_start || fd_tag.symbol != 0 || fd_tag.segment != 0 || fd_tag.kind != KIND_DATA
          || fd_tag.layer != LAYER_A || fd_tag.epoch != 0 || fd_tag.valid)
        $fatal(1, "window %0d: tag fields not zero", w);
      if (int'(fd_move) != win_move[w]) $fatal(1, "window %0d: window move %0d", w, fd_move);
      if (int'(fd_exp) != symbol_exp) $fatal(1, "window %0d: exponent changed in the symbol", w);
      if (int'(fd_exp) != bit_exp[w])
        $fatal(1, "window %0d: exponent %0d, bit-true model %0d", w, fd_exp, bit_exp[w]);
      if (int'(fd_data.re) != bit_re[w][carrier_count] || int'(fd_data.im) != bit_im[w][carrier_count])
        $fatal(
            1,
            "window %0d carrier %0d: %0d %0d, bit-true model %0d %0d",
            w,
            fd_tag.carrier,
            int'(fd_data.re),
            int'(fd_data.im),
            bit_re[w][carrier_count],
            bit_im[w][carrier_count]
        );
      bit_checked++;
      scale   = 2.0 ** symbol_exp;
      diff_re = real'(fd_data.re) * scale - exp_re[w][carrier_count];
      diff_im = real'(fd_data.im) * scale - exp_im[w][carrier_count];
      signal_power += exp_re[w][carrier_count] ** 2 + exp_im[w][carrier_count] ** 2;
      error_power += diff_re ** 2 + diff_im ** 2;
      carrier_count++;
      if (carrier_count == exp_count[w]) begin
        real sqnr;
        sqnr = 10.0 * $log10(signal_power / error_power);
        $display("symbol %0d mode %0d exponent %0d carriers %0d SQNR %0.2f dB", w, win_mode[w],
                 symbol_exp, carrier_count, sqnr);
        if (sqnr < SQNR_MIN_DB)
          $fatal(1, "window %0d: SQNR %0.2f dB below %0.1f dB", w, sqnr, SQNR_MIN_DB);
        if (win_prune[w] != 0 || SMALL_BUILD) begin
          $display(
              "symbol %0d pruned: SQNR %0.2f dB, whole transform on the same carriers %0.2f dB", w,
              sqnr, exp_whole_sqnr[w]);
          if (sqnr < exp_whole_sqnr[w] - PRUNE_LOSS_MAX_DB)
            $fatal(1, "window %0d: pruning lost %0.2f dB", w, exp_whole_sqnr[w] - sqnr);
        end
        if (sqnr < min_sqnr[win_mode[w]]) min_sqnr[win_mode[w]] = sqnr;
        void'(pending.pop_front());
        if (job_after_readout != 0) start_job();
        symbols_done++;
        last_symbol_mode = win_mode[w];
        symbol_in_run = 1;
        carrier_count = 0;
      end
    end
  end

  // job driver and monitor
  int job_expected [$];
  bit job_busy = 0;

  // one job per symbol, offered with its first carrier or after its last
  task automatic start_job();
    if (jobs_started < jobs) begin
      fork
        automatic int job_index = jobs_started;
        drive_job(job_index);
      join_none
      jobs_started++;
    end
  endtask

  // a job offered so that zk_fft allocates it 0 or 1 clock before the window's last sample,
  // and the window then waits for the whole job
  task automatic late_job(input int w, input int pace);
    fork
      begin
        repeat ((win_size[w] - 1) * pace - job_lead - (w % 2)) @(posedge clk);
        if (!in_reset) start_job();
      end
    join_none
  endtask

  task automatic drive_job(input int j);
    int n = 0;
    bit take;
    wait (!job_busy);
    job_busy = 1;
    @(posedge clk);
    if (zk_mode_e'(job_mode[j] - 1) != mode)
      $fatal(1, "job %0d: mode differs from the collecting window", j);
    job_expected.push_back(j);
    while (n < job_size[j]) begin
      job_valid   <= $urandom_range(0, 99) < job_valid_pct;
      // only the first point's narrow flag counts
      job_narrow  <= (n == 0) ? (job_is_narrow[j] != 0) : 1'($urandom);
      job_data.re <= 16'(job_re[j][n]);
      job_data.im <= 16'(job_im[j][n]);
      @(negedge clk);
      take = job_valid && job_ready;
      @(posedge clk);
      if (take) n++;
    end
    job_valid <= 1'b0;
    job_busy = 0;
  endtask

  int  job_count = 0;
  int  job_exp;
  real job_signal;
  real job_error;
  real min_job_sqnr = 1000.0;

  always @(negedge clk) begin
    if (!in_reset && prof_valid && prof_ready) begin
      int  j;
      real scale;
      if (job_expected.size() == 0) $fatal(1, "job result with no job");
      j = job_expected[0];
      if (job_count == 0) begin
        job_exp = int'(prof_exp);
        job_signal = 0.0;
        job_error = 0.0;
      end
      if (int'(prof_exp) != job_exp) $fatal(1, "job %0d: exponent changed", j);
      if (int'(prof_exp) != jbit_exp[j])
        $fatal(1, "job %0d: exponent %0d, bit-true model %0d", j, prof_exp, jbit_exp[j]);
      if (int'(prof_data.re) != jbit_re[j][job_count] || int'(prof_data.im) != jbit_im[j][job_count])
        $fatal(
            1,
            "job %0d point %0d: %0d %0d, bit-true model %0d %0d",
            j,
            job_count,
            int'(prof_data.re),
            int'(prof_data.im),
            jbit_re[j][job_count],
            jbit_im[j][job_count]
        );
      bit_checked++;
      if (prof_last != (job_count == job_size[j] - 1))
        $fatal(1, "job %0d: last flag at %0d", j, job_count);
      scale = 2.0 ** job_exp;
      job_signal += jexp_re[j][job_count] ** 2 + jexp_im[j][job_count] ** 2;
      job_error += (real'(prof_data.re) * scale - jexp_re[j][job_count]) ** 2
          + (real'(prof_data.im) * scale - jexp_im[j][job_count]) ** 2;
      job_count++;
      if (job_count == job_size[j]) begin
        real sqnr;
        sqnr = 10.0 * $log10(job_signal / job_error);
        $display("job %0d mode %0d points %0d exponent %0d SQNR %0.2f dB", j, job_mode[j],
                 job_size[j], job_exp, sqnr);
        if (sqnr < SQNR_MIN_DB)
          $fatal(1, "job %0d: SQNR %0.2f dB below %0.1f dB", j, sqnr, SQNR_MIN_DB);
        if (sqnr < min_job_sqnr) min_job_sqnr = sqnr;
        void'(job_expected.pop_front());
        jobs_done++;
        job_count = 0;
        job_in_run = 1;
        last_job_mode = job_mode[j];
      end
    end
  end

  // clocks from the edge that takes a window's last sample to the edge that raises o_fd_valid
  // for its first carrier, by mode, pruning and a job allocated before the window ended
  longint win_end[MAX_WINDOWS];
  bit win_job[MAX_WINDOWS];
  bit win_queued[MAX_WINDOWS];
  bit job_open = 0;
  longint job_allocated = 0;
  bit output_open = 0;
  int open_window = 0;
  int windows_behind_job = 0;
  int least_latency[4][2][2];
  int most_latency[4][2][2];

  initial begin
    for (int m = 0; m < 4; m++) begin
      for (int p = 0; p < 2; p++) begin
        for (int j = 0; j < 2; j++) begin
          least_latency[m][p][j] = 0;
          most_latency[m][p][j]  = 0;
        end
      end
    end
  end

  always @(negedge clk) begin
    if (in_reset) begin
      job_open = 0;
      output_open = 0;
    end else begin
      // a job holds the engine from its allocation, before its first point is taken
      if (u_dut.job_alloc) begin
        job_open = 1;
        job_allocated = cycle + 1;
      end
      if (prof_valid && prof_ready && prof_last) job_open = 0;
      if (td_valid && td_last) begin
        win_end[td_window] = cycle + 1;
        win_job[td_window] = job_open;
        win_queued[td_window] = pending.size() != 0;
        if (job_open) begin
          windows_behind_job++;
          $display("window %0d ends %0d clocks after its job was allocated", td_window,
                   cycle + 1 - job_allocated);
        end
      end
      if (fd_valid && !output_open) begin
        int w;
        int m;
        int p;
        int j;
        int latency;
        int limit;
        if (pending.size() == 0) $fatal(1, "symbol output with no completed window");
        w = pending[0];
        m = win_mode[w];
        p = (win_prune[w] != 0 || SMALL_BUILD) ? 1 : 0;
        j = win_job[w] ? 1 : 0;
        latency = int'(cycle - win_end[w]);
        limit = limit_clocks(m, j != 0 ? 25 : 20);
        // a window that ends before the symbol ahead of it has left waits for that symbol's
        // readout, which the output stall tests hold back on purpose
        if (win_queued[w]) begin
          $display("window %0d mode %0d behind an earlier symbol: first carrier offered %0d clocks",
                   w, m, latency);
        end else begin
          $display(
              "window %0d mode %0d%s%s: first carrier offered %0d clocks after the last sample", w,
              m, p != 0 ? " pruned" : "", j != 0 ? " behind a job" : "", latency);
          if (latency <= 0 || latency > limit)
            $fatal(1, "window %0d: output latency %0d outside 1 to %0d clocks", w, latency, limit);
          if (most_latency[m][p][j] == 0 || latency < least_latency[m][p][j])
            least_latency[m][p][j] = latency;
          if (latency > most_latency[m][p][j]) most_latency[m][p][j] = latency;
        end
        output_open = 1;
        open_window = w;
      end
      if (fd_valid && fd_ready && output_open
          && fd_tag.carrier == zk_carrier_t'(exp_first[open_window] + exp_count[open_window] - 1))
        output_open = 0;
    end
  end

  // busy clocks and buffer accesses per run of o_busy
  int busy_run = 0;
  int run_accesses = 0;
  int max_accesses[4] = '{0, 0, 0, 0};
  always @(negedge clk) begin
    if (in_reset) begin
      busy_run = 0;
      run_accesses = 0;
      symbol_in_run = 0;
      job_in_run = 0;
    end else if (busy) begin
      busy_run++;
      // the collection of the next window is not the symbol's work
      run_accesses += $countones(u_dut.ram_ce) - int'(u_dut.collect_wr_en);
    end else if (busy_run > 0) begin
      if (symbol_in_run && !job_in_run) begin
        $display(
            "busy run of %0d clocks and %0d buffer accesses for one mode-%0d symbol (limit %0d)",
            busy_run, run_accesses, last_symbol_mode, limit_clocks(last_symbol_mode, 20));
        if (busy_run > max_busy[last_symbol_mode]) max_busy[last_symbol_mode] = busy_run;
        if (run_accesses > max_accesses[last_symbol_mode])
          max_accesses[last_symbol_mode] = run_accesses;
        if (check_busy != 0 && busy_run > limit_clocks(last_symbol_mode, 20))
          $fatal(
              1, "mode %0d: %0d busy clocks exceed 20%% of the symbol", last_symbol_mode, busy_run
          );
      end else if (symbol_in_run && job_in_run && last_job_mode == last_symbol_mode) begin
        $display("busy run of %0d clocks for a mode-%0d symbol and its %s job (limit %0d)",
                 busy_run, last_symbol_mode, (narrow_jobs != 0) ? "narrow" : "N/4", limit_clocks(
                 last_symbol_mode, 25));
        if (busy_run > max_busy_job[last_symbol_mode]) max_busy_job[last_symbol_mode] = busy_run;
        if (check_busy != 0 && busy_run > limit_clocks(last_symbol_mode, 25))
          $fatal(
              1,
              "mode %0d: %0d busy clocks with the job exceed 25%% of the symbol",
              last_symbol_mode,
              busy_run
          );
      end else if (job_in_run && !symbol_in_run) begin
        $display("busy run of %0d clocks for one mode-%0d %s job", busy_run, last_job_mode,
                 (narrow_jobs != 0) ? "narrow" : "N/4");
        if (busy_run > max_busy_job_alone[last_job_mode])
          max_busy_job_alone[last_job_mode] = busy_run;
      end else begin
        $display("busy run of %0d clocks (symbol %0d, job %0d)", busy_run, symbol_in_run,
                 job_in_run);
      end
      busy_run = 0;
      run_accesses = 0;
      symbol_in_run = 0;
      job_in_run = 0;
    end
  end

  // every flop-group enable and RAM chip enable of the unit
  localparam int ENABLES = 16;
  logic [ENABLES-1:0] unit_enables;
  bit idle_expected = 0;

  assign unit_enables = {
    u_dut.u_collect.window_en,
    u_dut.u_collect.sample_en,
    u_dut.collect_complete,
    u_dut.symbol_start,
    u_dut.symbol_out_start,
    u_dut.job_alloc,
    u_dut.job_take,
    u_dut.job_wr_en_r,
    u_dut.engine_done,
    u_dut.overrun_r,
    u_dut.u_engine.active || u_dut.u_engine.i_start,
    u_dut.u_engine.u_butterfly.o_busy,
    u_dut.u_engine.twiddle_en,
    u_dut.u_symbol_out.o_busy || u_dut.u_symbol_out.i_start,
    u_dut.u_job_out.o_busy || u_dut.u_job_out.i_start,
    u_dut.ram_ce != '0
  };

  always @(negedge clk) begin
    if (idle_expected && unit_enables != '0)
      $fatal(
          1,
          "idle unit at cycle %0d: enables %016b, see unit_enables for the order",
          cycle,
          unit_enables
      );
  end

  // no input, samples outside any window, then window starts and job requests with i_enable low
  localparam int IDLE_CLOCKS = 2000;

  task automatic idle_phases();
    idle_expected = 1;
    repeat (IDLE_CLOCKS) @(posedge clk);
    send_samples(IDLE_CLOCKS / 4, 4, 0);
    enable <= 1'b0;
    job_valid <= 1'b1;
    send_samples(IDLE_CLOCKS / 4, 4, 64);
    job_valid <= 1'b0;
    @(posedge clk);
    idle_expected = 0;
    enable <= 1'b1;
    $display("no flop-group or RAM enable over %0d idle clocks", 3 * IDLE_CLOCKS);
  endtask

  // end of test
  initial begin
    job_valid  = 1'b0;
    job_data   = '0;
    job_narrow = 1'b0;
    wait (driver_done);
    wait (symbols_done == symbols_expected && jobs_done == jobs_started && !busy);
    repeat (20) @(negedge clk);
    if (busy || fd_valid || prof_valid) $fatal(1, "activity after the last symbol");
    if (overruns != expect_overruns)
      $fatal(1, "%0d overruns, expected %0d", overruns, expect_overruns);
    if (jobs_done != jobs) $fatal(1, "%0d of %0d jobs done", jobs_done, jobs);
    if (symbols_done == 0) $fatal(1, "no symbol checked");
    if (idle_check != 0) idle_phases();
    for (int m = 1; m <= 3; m++) begin
      if (min_sqnr[m] < 1000.0) $display("mode %0d: lowest symbol SQNR %0.2f dB", m, min_sqnr[m]);
      if (max_busy[m] > 0)
        $display(
            "mode %0d: most busy clocks per symbol %0d of limit %0d, most buffer accesses %0d",
            m,
            max_busy[m],
            limit_clocks(
                m, 20
            ),
            max_accesses[m]
        );
      if (max_busy_job[m] > 0)
        $display(
            "mode %0d: most busy clocks per symbol and job %0d of limit %0d",
            m,
            max_busy_job[m],
            limit_clocks(
                m, 25
            )
        );
    end
    // a job that runs after its symbol's readout adds its own run to the symbol's
    for (int m = 1; m <= 3; m++) begin
      if (max_busy[m] > 0 && max_busy_job_alone[m] > 0) begin
        $display("mode %0d: most busy clocks per symbol plus its job run alone %0d of limit %0d",
                 m, max_busy[m] + max_busy_job_alone[m], limit_clocks(m, 25));
        if (check_busy != 0 && max_busy[m] + max_busy_job_alone[m] > limit_clocks(m, 25))
          $fatal(1, "mode %0d: symbol and job exceed 25%% of the symbol", m);
      end
    end
    for (int m = 1; m <= 3; m++) begin
      for (int p = 0; p < 2; p++) begin
        for (int j = 0; j < 2; j++) begin
          if (most_latency[m][p][j] > 0)
            $display(
                "mode %0d%s%s: output latency %0d to %0d clocks (limit %0d)",
                m,
                p != 0 ? " pruned" : "",
                j != 0 ? " behind a job" : "",
                least_latency[m][p][j],
                most_latency[m][p][j],
                limit_clocks(
                    m, j != 0 ? 25 : 20
                )
            );
        end
      end
    end
    if (job_lead >= 0 && windows_behind_job != jobs)
      $fatal(
          1, "%0d of %0d jobs allocated before the end of their window", windows_behind_job, jobs
      );
    if (jobs > 0) $display("lowest job SQNR %0.2f dB", min_job_sqnr);
    $display("%0d symbols, %0d jobs, %0d overruns, %0d resets checked", symbols_done, jobs_done,
             overruns, reset_events);
    $display("%0d values equal to the bit-true model", bit_checked);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles, %0d of %0d symbols, %0d jobs", WATCHDOG, symbols_done,
           symbols_expected, jobs_done);
  end

  // cover points
  zk_reset_cover u_reset_cover (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_dp_rst_n(dp_rst_n),
      .i_traffic (td_valid)
  );

endmodule
