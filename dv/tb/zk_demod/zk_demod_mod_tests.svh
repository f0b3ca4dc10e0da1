  // zk_demap and zk_vit boundaries, logged for check_mod.py

  bit unit_log = 1'b0;
  int unit_demap_in = 0, unit_demap_out = 0, unit_vit_out = 0;
  int unit_cells = 0, unit_steps = 0, unit_bytes = 0;
  bit unit_in_reset = 1'b1;

  task automatic unit_log_open();
    unit_demap_in  = $fopen("demap_in.txt", "w");
    unit_demap_out = $fopen("demap_out.txt", "w");
    unit_vit_out   = $fopen("vit_out.txt", "w");
    if (unit_demap_in == 0 || unit_demap_out == 0 || unit_vit_out == 0)
      $fatal(1, "cannot open the unit boundary logs");
    unit_log = 1'b1;
  endtask

  // a reset opens a new section in every log
  always @(posedge clk)
    if (unit_log) begin
      bit in_reset;
      in_reset = !dut.u_demap.i_rst_n || !dut.u_demap.i_dp_rst_n;
      if (in_reset && !unit_in_reset) begin
        $fwrite(unit_demap_in, "d\n");
        $fwrite(unit_demap_out, "d\n");
        $fwrite(unit_vit_out, "d\n");
      end
      unit_in_reset = in_reset;
    end

  // cells into zk_demap with the published modulation and rate of their layer
  always @(posedge clk)
    if (unit_log && !unit_in_reset) begin
      if (dut.u_demap.i_layer_restart != '0)
        $fwrite(unit_demap_in, "r %0d\n", dut.u_demap.i_layer_restart);
      if (dut.u_demap.i_cell_valid && dut.u_demap.o_cell_ready) begin
        int layer, set;
        logic signed [7:0] i, q;
        layer = int'(dut.u_demap.i_cell_tag.layer);
        set   = int'(dut.u_demap.i_cell_tag.epoch[0]);
        i     = dut.u_demap.i_cell_data.i;
        q     = dut.u_demap.i_cell_data.q;
        $fwrite(unit_demap_in, "c %0d %0d %0d %0d %0d %0d %0d", layer,
                dut.u_demap.i_cell_tag.frame_start, dut.u_demap.i_cell_tag.epoch,
                dut.u_demap.i_cell_tag.valid, i, q, dut.u_demap.i_cell_data.csi);
        // the published set of every layer, which a DQPSK start reads
        for (int l = 0; l < 3; l++)
          if (l < LAYERS)
            $fwrite(unit_demap_in, " %0d %0d %0d",
                    dut.u_demap.i_param_sets[set].layer[l].modulation,
                    dut.u_demap.i_param_sets[set].layer[l].rate,
                    dut.u_demap.i_param_sets[set].layer[l].segments);
          else $fwrite(unit_demap_in, " 7 7 0");
        $fwrite(unit_demap_in, "\n");
        unit_cells++;
      end
    end

  // steps out of zk_demap, which are the steps into zk_vit
  always @(posedge clk)
    if (unit_log && !unit_in_reset) begin
      if (dut.u_vit.i_restart != '0) $fwrite(unit_demap_out, "r %0d\n", dut.u_vit.i_restart);
      if (dut.u_demap.o_llr_valid && dut.u_demap.i_llr_ready) begin
        // copied first, because $signed on a struct member printed whole words
        logic signed [3:0] g1, g2;
        g1 = dut.u_demap.o_llr_data.g1;
        g2 = dut.u_demap.o_llr_data.g2;
        $fwrite(unit_demap_out, "s %0d %0d %0d %0d %0d %0d\n", dut.u_demap.o_llr_tag.layer,
                dut.u_demap.o_llr_tag.frame_start, dut.u_demap.o_llr_tag.epoch,
                dut.u_demap.o_llr_tag.valid, g1, g2);
        unit_steps++;
      end
    end

  // bytes out of zk_vit
  always @(posedge clk)
    if (unit_log && !unit_in_reset && dut.u_vit.o_byte_valid && dut.u_vit.i_byte_ready) begin
      $fwrite(unit_vit_out, "b %0d %0d %0d %0d %0d\n", dut.u_vit.o_byte_tag.layer,
              dut.u_vit.o_byte_tag.frame_start, dut.u_vit.o_byte_tag.epoch,
              dut.u_vit.o_byte_tag.valid, dut.u_vit.o_byte_data);
      unit_bytes++;
    end

  // the bit-true models of both units, run on the logged inputs
  task automatic unit_check();
    int status;
    unit_log = 1'b0;
    $fclose(unit_demap_in);
    $fclose(unit_demap_out);
    $fclose(unit_vit_out);
    $display("unit logs: %0d cells into zk_demap, %0d steps into zk_vit, %0d bytes out of zk_vit",
             unit_cells, unit_steps, unit_bytes);
    status = $system("sh unit_check.sh");
    if (status != 0) $fatal(1, "zk_demap or zk_vit differs from the bit-true model (status %0d)", status);
  endtask

  initial if ($test$plusargs("unit_check")) unit_log_open();

  // acquisition with nothing forced, and lock watched through o_irq

  localparam int IRQ_BIT_FRAME_LOCK = 0;
  localparam int IRQ_BIT_LOCK_LOST = 1;
  localparam int IRQ_BIT_PARAM_MISMATCH = 3;
  localparam int IRQ_BIT_SYMBOL_OVERRUN = 4;
  localparam int ACQUIRE_SYMBOLS = 260;

  bit acquire = 1'b0;
  bit lock_watch = 1'b0;
  int locked_symbol = -1;

  initial acquire = $test$plusargs("acquire");

  // once locked, a lock loss, a confirmed parameter mismatch or a symbol
  // overrun would restart layers, which this flow must never see
  always @(negedge clk)
    if (lock_watch && irq) begin
      logic [31:0] status;
      lock_watch = 1'b0;
      apb.read_ok(ADDR_IRQ_STATUS, status);
      $fatal(1, "lock cycled: IRQ_STATUS 0x%03h at symbol %0d, locked since symbol %0d", status,
             symbol_now(), locked_symbol);
    end

  // integer carrier offset with mode and GI forced (+offset_check): the first
  // zk_pilot symbol after GI lock has no predecessor, four more make the first
  // decision, three settle after its report and eight more make the two
  // agreeing decisions of the lock, so 5 and 16 zk_pilot symbols, to which up
  // to four symbols of window, FFT and input pipeline are added
  localparam int OFFSET_REPORT_SYMBOLS = 9;
  localparam int OFFSET_LOCK_SYMBOLS = 20;

  bit offset_check = 1'b0;
  bit force_mode_gi = 1'b0;
  int offset_expected = 0;

  initial begin
    offset_check  = $test$plusargs("offset_check");
    force_mode_gi = $test$plusargs("force_mode_gi");
  end

  task automatic read_offset();
    int fd, n;
    fd = $fopen("offset.txt", "r");
    if (fd == 0) $fatal(1, "cannot open offset.txt");
    n = $fscanf(fd, "%d", offset_expected);
    if (n != 1) $fatal(1, "offset.txt unreadable");
    $fclose(fd);
  endtask

  // CFO moves only by the fractional estimate at GI lock and by integer
  // reports until the offset lock, because zk_pilot sends no CFO estimate
  // before it, so every report is seen in CFO as a whole number of carriers
  task automatic offset_acquire();
    logic [31:0] status, cfo, prior, base;
    int carrier, delta, gi_symbol, after;
    longint gi_cycle;
    int decisions[$];
    bit based;
    carrier = 1 << (24 - 10 - case_mode);
    read_offset();
    do begin
      repeat (200) @(negedge clk);
      poll_status(status);
      if (symbol_now() > first_symbol + 40) $fatal(1, "no GI lock within 40 symbols");
    end while (!status[STATUS_GI_LOCK]);
    gi_symbol = symbol_now();
    gi_cycle = cycle;
    apb.read_ok(ADDR_CFO, prior);
    $display("GI lock at symbol %0d, CFO 0x%08h; offset of %0d carriers expected, %0d per carrier",
             gi_symbol, prior, offset_expected, carrier);
    based = 1'b0;
    base = prior;
    forever begin
      repeat (200) @(negedge clk);
      poll_status(status);
      apb.read_ok(ADDR_CFO, cfo);
      after = symbol_now() - gi_symbol;
      if (!status[STATUS_GI_LOCK]) $fatal(1, "GI lock fell at symbol %0d", symbol_now());

      // the fractional estimate of the accepting block, within half a carrier
      if (!based) begin
        if (cfo != prior)
          $display("CFO 0x%08h at symbol %0d, fractional estimate", cfo, symbol_now());
        if ($signed(cfo - base) >= carrier / 2 || -$signed(cfo - base) >= carrier / 2)
          $fatal(1, "CFO moved from 0x%08h to 0x%08h within a symbol of GI lock", base, cfo);
        prior = cfo;
        if (cycle - gi_cycle >= longint'(symbol_samples) * spacing) begin
          based = 1'b1;
          base  = cfo;
        end
        continue;
      end

      if (status[STATUS_OFFSET_LOCK]) break;
      if (cfo != prior) begin
        delta = $signed(cfo - prior);
        if (delta % carrier != 0)
          $fatal(1, "CFO moved by %0d at symbol %0d before the offset lock, not whole carriers",
                 delta, symbol_now());
        decisions.push_back(delta / carrier);
        $display("integer offset report of %0d carriers at symbol %0d, %0d symbols after GI lock, CFO 0x%08h",
                 delta / carrier, symbol_now(), after, cfo);
        if (decisions.size() == 1 && delta != offset_expected * carrier)
          $fatal(1, "first integer-offset decision moved CFO by %0d (%0d carriers) at symbol %0d, the signal is %0d carriers off",
                 delta, delta / carrier, symbol_now(), offset_expected);
        if (decisions.size() > 1)
          $fatal(1, "second integer-offset report (%0d carriers) at symbol %0d after the offset was found",
                 delta / carrier, symbol_now());
        prior = cfo;
      end
      if (decisions.size() == 0 && offset_expected != 0 && after > OFFSET_REPORT_SYMBOLS)
        $fatal(1, "no integer-offset report within %0d symbols of GI lock (CFO 0x%08h)",
               OFFSET_REPORT_SYMBOLS, cfo);
      if (after > OFFSET_LOCK_SYMBOLS)
        $fatal(1, "no OFFSET_LOCK within %0d symbols of GI lock at symbol %0d, reports %p, CFO 0x%08h",
               OFFSET_LOCK_SYMBOLS, gi_symbol, decisions, cfo);
    end

    // tracking may have added its first estimate in the symbol of the lock
    if (decisions.size() != (offset_expected != 0))
      $fatal(1, "OFFSET_LOCK at symbol %0d after %0d integer-offset reports", symbol_now(),
             decisions.size());
    delta = $signed(cfo - base) - offset_expected * carrier;
    if (delta >= carrier / 2 || -delta >= carrier / 2)
      $fatal(1, "CFO 0x%08h at the offset lock, %0d from the fractional estimate plus the offset",
             cfo, delta);
    $display("OFFSET_LOCK at symbol %0d, %0d symbols after GI lock, CFO 0x%08h", symbol_now(),
             after, cfo);
  endtask

  task automatic acquire_up();
    logic [31:0] status;
    logic [31:0] force_ctrl;
    int refused, limit, delay;
    delay = 16;
    void'($value$plusargs("ts_delay=%d", delay));
    reset_block(10);
    repeat (3) @(negedge clk);
    load_tables(refused);
    force_ctrl = '0;
    if (force_mode_gi) begin
      force_ctrl[FORCE_MODE_EN] = 1'b1;
      force_ctrl[FORCE_GI_EN] = 1'b1;
      force_ctrl[FORCE_MODE_LSB+:2] = 2'(case_mode - 1);
      force_ctrl[FORCE_GI_LSB+:2] = 2'(case_gi);
    end
    apb.write_ok(ADDR_FORCE_CTRL, force_ctrl);
    apb.write_ok(ADDR_TS_START_DELAY, 32'(delay));
    ts_delay_set = delay;
    apb.write_ok(ADDR_CTRL, 32'h2);
    player.start(spacing);
    $display("released with %s at symbol %0d", force_mode_gi ? "mode and GI forced" :
             "nothing forced", symbol_now());

    // mode, GI and offset, then frame timing and parameters from TMCC
    if (offset_check) offset_acquire();
    wait_locks(40);
    limit = symbol_now() + ACQUIRE_SYMBOLS;
    do begin
      repeat (1000) @(negedge clk);
      poll_status(status);
      if (symbol_now() > limit)
        $fatal(1, "no frame lock within %0d symbols (STATUS 0x%03h)", ACQUIRE_SYMBOLS, status);
    end while (!status[STATUS_FRAME_LOCK]);
    locked_symbol = symbol_now();
    apb.write_ok(ADDR_IRQ_STATUS, 32'hFFF);
    apb.write_ok(ADDR_IRQ_ENABLE, 32'((1 << IRQ_BIT_LOCK_LOST) | (1 << IRQ_BIT_PARAM_MISMATCH) |
                                      (1 << IRQ_BIT_SYMBOL_OVERRUN)));
    lock_watch = 1'b1;
    $display("frame lock at symbol %0d, lock watch armed", locked_symbol);
  endtask

  // zk_vit occupancy between block starts, after the first blocks

  localparam int OCCUPANCY_SKIP_BLOCKS = 16;
  localparam real OCCUPANCY_LIMIT = 0.65;
  localparam int IRQ_BIT_TS_DROP = 7;
  localparam int COUNT_DROPPED_A = 2;

  bit occupancy = 1'b0;
  bit busy_prior = 1'b0;
  int block_starts = 0;
  longint busy_run = 0, clocks_run = 0, busy_clocks = 0, window_clocks = 0;

  initial occupancy = $test$plusargs("occupancy");

  always @(posedge clk)
    if (occupancy && rst_n) begin
      if (dut.u_vit.o_busy && !busy_prior) begin
        block_starts++;
        // the window always ends on a block start
        busy_clocks   = busy_run;
        window_clocks = clocks_run;
      end
      if (block_starts > OCCUPANCY_SKIP_BLOCKS) begin
        clocks_run++;
        if (dut.u_vit.o_busy) busy_run++;
      end
      busy_prior = dut.u_vit.o_busy;
    end

  task automatic occupancy_check();
    logic [31:0] status, dropped;
    real share;
    apb.read_ok(ADDR_IRQ_STATUS, status);
    apb.read_ok(ADDR_COUNT_BASE + 16'(4 * COUNT_DROPPED_A), dropped);
    if (window_clocks == 0) $fatal(1, "occupancy: no block after the first %0d", OCCUPANCY_SKIP_BLOCKS);
    share = real'(busy_clocks) / real'(window_clocks);
    $display("zk_vit occupancy %.2f%% over %0d blocks (%0d of %0d clocks) at %0d clocks per sample",
             100.0 * share, block_starts - 1 - OCCUPANCY_SKIP_BLOCKS, busy_clocks, window_clocks,
             spacing);
    $display("TS queue drops %0d, IRQ_STATUS 0x%03h", dropped, status);
    if (share > OCCUPANCY_LIMIT)
      $fatal(1, "zk_vit occupancy %.2f%% above the specification's 65%%", 100.0 * share);
    if (dropped != 0 || status[IRQ_BIT_TS_DROP] || status[IRQ_BIT_SYMBOL_OVERRUN])
      $fatal(1, "TS queue drops %0d, IRQ_STATUS 0x%03h: overflow or symbol overrun", dropped,
             status);
  endtask

  task automatic mod_checks();
    if (unit_log) unit_check();
    if (occupancy) occupancy_check();
  endtask
