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

  task automatic acquire_up();
    logic [31:0] status;
    int refused, limit, delay;
    delay = 16;
    void'($value$plusargs("ts_delay=%d", delay));
    reset_block(10);
    repeat (3) @(negedge clk);
    load_tables(refused);
    apb.write_ok(ADDR_FORCE_CTRL, 32'h0);
    apb.write_ok(ADDR_TS_START_DELAY, 32'(delay));
    ts_delay_set = delay;
    apb.write_ok(ADDR_CTRL, 32'h2);
    player.start(spacing);
    $display("released with nothing forced at symbol %0d", symbol_now());

    // mode, GI and offset, then frame timing and parameters from TMCC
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
