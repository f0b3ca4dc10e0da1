  // GI lock at the QPSK 1/2 crossing, loss detection time and MER per layer

  localparam int LEVEL_STATUS_LOCKS = 4'b0111;
  localparam int LEVEL_SUMMARY_SYMBOLS = 32;
  localparam int MER_READINGS = 6;
  localparam int MER_READ_SYMBOLS = 4;
  localparam int MER_SETTLE_SYMBOLS = 8;

  // every byte on the TS port, for check_level.py
  int level_ts_fd = 0;

  always @(posedge clk)
    if (level_ts_fd != 0 && ts_tvalid && ts_tready)
      $fwrite(level_ts_fd, "%02h %0d %0d\n", ts_tdata, ts_tuser, ts_tlast);

  task automatic level_script(input string name);
    int status;
    status = $system($sformatf("sh %s", name));
    if (status != 0) $fatal(1, "%s failed against the model (status %0d)", name, status);
  endtask

  // MER_A..C with the symbol being played, for check_level.py
  int mer_fd = 0;

  task automatic mer_read();
    logic [31:0] value[3];
    if (mer_fd == 0) mer_fd = $fopen("mer_read.txt", "w");
    if (mer_fd == 0) $fatal(1, "cannot open mer_read.txt");
    for (int l = 0; l < 3; l++) apb.read_ok(ADDR_MER_A + 16'(4 * l), value[l]);
    $fwrite(mer_fd, "%0d %04h %04h %04h\n", symbol_now(), value[0][15:0], value[1][15:0],
            value[2][15:0]);
    $display("MER at symbol %0d: A %.2f dB, B %.2f dB, C %.2f dB", symbol_now(),
             real'(value[0][15:0]) / 256.0, real'(value[1][15:0]) / 256.0,
             real'(value[2][15:0]) / 256.0);
  endtask

  task automatic mer_check();
    if (mer_fd == 0) $fatal(1, "no MER reading was taken");
    $fclose(mer_fd);
    mer_fd = 0;
    level_script("mer_check.sh");
  endtask

  // a test with +mer_check reads the registers at its end
  task automatic mer_at_end();
    if (!$test$plusargs("mer_check")) return;
    mer_read();
    mer_check();
  endtask

  // static cases: several 4,096-cell windows after the forced set took effect
  task automatic test_mer();
    int boundary;
    slot_check = 1'b1;
    sink.ready_percent = 100;
    bring_up(1'b1, 1'b1, 16);
    boundary = (symbol_now() / FRAME_SYMBOLS + 1) * FRAME_SYMBOLS;
    while (symbol_now() < boundary + MER_SETTLE_SYMBOLS) repeat (2000) @(negedge clk);
    for (int k = 0; k < MER_READINGS; k++) begin
      if (k != 0) repeat (MER_READ_SYMBOLS * symbol_samples * spacing) @(negedge clk);
      mer_read();
    end
    mer_check();
  endtask

  // On the samples of this make ber point the bit-true zk_sync model lost GI
  // lock at the lock monitor's reset values. Here every lock must hold from
  // SP lock to the end, and zk_demap, zk_vit and the TS must follow the model.
  task automatic test_lock_low_cn();
    logic [31:0] status;
    int end_symbol, limit, next_summary;
    end_symbol = first_symbol + sample_count / symbol_samples - 1;
    void'($value$plusargs("end_symbol=%d", end_symbol));
    slot_check = 1'b1;
    sink.ready_percent = 80;
    bring_up(1'b1, 1'b1, 16);
    level_ts_fd = $fopen("ts_out.txt", "w");
    if (level_ts_fd == 0) $fatal(1, "cannot open ts_out.txt");

    limit = symbol_now() + 40;
    do begin
      repeat (2000) @(negedge clk);
      poll_status(status);
      if (symbol_now() > limit) $fatal(1, "no SP lock within 40 symbols (STATUS 0x%03h)", status);
    end while ((status & LEVEL_STATUS_LOCKS) != LEVEL_STATUS_LOCKS);
    apb.write_ok(ADDR_IRQ_STATUS, 32'hFFF);
    apb.write_ok(ADDR_IRQ_ENABLE, 32'((1 << IRQ_BIT_LOCK_LOST) | (1 << IRQ_BIT_PARAM_MISMATCH) |
                                      (1 << IRQ_BIT_SYMBOL_OVERRUN)));
    locked_symbol = symbol_now();
    lock_watch = 1'b1;
    $display("locks held from symbol %0d, watched to symbol %0d", locked_symbol, end_symbol);

    next_summary = symbol_now() + LEVEL_SUMMARY_SYMBOLS;
    while (symbol_now() < end_symbol) begin
      repeat (20000) @(negedge clk);
      poll_status(status);
      if (!status[STATUS_GI_LOCK])
        $fatal(1, "GI lock lost at symbol %0d (STATUS 0x%03h)", symbol_now(), status);
      if (symbol_now() >= next_summary) begin
        chain_summary("progress");
        next_summary += LEVEL_SUMMARY_SYMBOLS;
      end
    end
    lock_watch = 1'b0;
    chain_summary("end of the run");
    $display("no lock lost from symbol %0d to %0d", locked_symbol, symbol_now());
    $fclose(level_ts_fd);
    level_ts_fd = 0;
    if (!unit_log) $fatal(1, "%s needs +unit_check", test_name);
    unit_check();
    level_script("ts_check.sh");
  endtask

  // Loss of GI lock from the first sample of noise, read from STATUS every
  // sample period and from LOCK_LOST on o_irq, which lock_loss enables alone.
  // doc/sync.rst bounds it at D = (Lf + 1) K L + 2 samples, with the failure
  // limit Lf = 16 h while frame or SP lock holds and 4 h otherwise, and K = 1
  // in the large build. Frame and SP lock can only fall during the noise, so
  // their state at its start gives the limit that holds throughout.
  localparam int LOSS_PIPELINE_SAMPLES = 2;
  localparam int LOSS_NOISE_MARGIN = 4;

  bit     loss_watch = 1'b0;
  longint loss_irq_cycle = -1;
  int     loss_blocks = 0;
  int     loss_hysteresis = 0;

  always @(posedge clk) if (loss_watch && irq && loss_irq_cycle < 0) loss_irq_cycle = cycle;

  // blocks to the loss, and the symbols of noise that cover them
  task automatic lock_loss_plan(output int noise_symbols);
    logic [31:0] status, hysteresis;
    int limit;
    apb.read_ok(ADDR_STATUS, status);
    apb.read_ok(ADDR_LOCK_HYSTERESIS, hysteresis);
    loss_hysteresis = hysteresis[3:0] == 0 ? 1 : int'(hysteresis[3:0]);
    limit = status[STATUS_FRAME_LOCK] || status[STATUS_SP_LOCK] ? 16 * loss_hysteresis
        : 4 * loss_hysteresis;
    loss_blocks = limit + 1;
    noise_symbols = loss_blocks + LOSS_NOISE_MARGIN;
    $display("lock monitor limit %0d blocks (STATUS 0x%03h, LOCK_HYSTERESIS[3:0] %0d)", limit,
             status, hysteresis[3:0]);
  endtask

  task automatic lock_loss_watch(input int cut_from);
    logic [31:0] status;
    longint bound, fell, raised;
    if (loss_blocks == 0) $fatal(1, "lock_loss_watch before lock_loss_plan");
    bound = longint'(loss_blocks) * symbol_samples + LOSS_PIPELINE_SAMPLES;
    loss_irq_cycle = -1;
    loss_watch = 1'b1;
    while (player.played < cut_from) begin
      @(negedge clk);
      if (loss_irq_cycle >= 0)
        $fatal(1, "LOCK_LOST %0d samples before the noise", cut_from - sample_at(loss_irq_cycle));
    end

    // a STATUS read lags the fall by up to one sample period
    do begin
      repeat (spacing) @(negedge clk);
      apb.read_ok(ADDR_STATUS, status);
      if (sample_at(cycle) - cut_from > bound + 1)
        $fatal(1, "GI lock held %0d samples into the noise, the bound of doc/sync.rst is %0d",
               sample_at(cycle) - cut_from, bound);
    end while (status[STATUS_GI_LOCK]);
    fell = sample_at(cycle) - cut_from;
    repeat (4) @(negedge clk);
    loss_watch = 1'b0;
    if (loss_irq_cycle < 0) $fatal(1, "GI lock fell without LOCK_LOST on o_irq");
    raised = sample_at(loss_irq_cycle) - cut_from;
    $display("GI_LOCK read 0 %0d samples (%.2f symbols) and LOCK_LOST rose %0d samples after the first noise sample, bound %0d",
             fell, real'(fell) / symbol_samples, raised, bound);
    if (raised > bound)
      $fatal(1, "LOCK_LOST %0d samples into the noise, the bound of doc/sync.rst is %0d", raised,
             bound);
  endtask

  task automatic level_test(input string name);
    case (name)
      "lock_qpsk12_cn48": test_lock_low_cn();
      "mer_qpsk", "mer_16qam", "mer_64qam": test_mer();
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask

  initial begin
    wait (group == GROUP_LEVEL);
    level_test(test_name);
    group_done = 1'b1;
  end
