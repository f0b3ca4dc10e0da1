  // commits written while CTRL.DP_RESET holds the datapath, and the first
  // slot-map bank switch after a start

  // a forced set committed with 0x3 and released with 0x0 a few cycles
  // later, with nothing at the input; rounds differ in the hold and the set
  task automatic test_commit_under_reset();
    localparam int ROUNDS = 3;
    int holds[ROUNDS] = '{5, 37, 200};
    logic [31:0] sets[ROUNDS][3] = '{
        '{32'h0000_1011, 32'h0000_C022, UNUSED_LAYER},
        '{32'h0000_D001, UNUSED_LAYER, UNUSED_LAYER},
        '{32'h0000_5043, 32'h0000_4012, 32'h0000_4031}
    };
    bit flags[ROUNDS] = '{1'b1, 1'b0, 1'b1};
    logic [31:0] force_ctrl, data;
    string when;
    for (int round = 0; round < ROUNDS; round++) begin
      reset_block(10);
      repeat (3) @(negedge clk);
      for (int l = 0; l < 3; l++) apb.write_ok(ADDR_FORCE_LAYER_A + 16'(4 * l), sets[round][l]);
      force_ctrl = 32'(1 << FORCE_PARAMS_EN) | 32'(flags[round]) << FORCE_PARTIAL_FLAG;
      apb.write_ok(ADDR_FORCE_CTRL, force_ctrl);
      apb.write_ok(ADDR_CTRL, 32'h3);
      repeat (holds[round]) @(negedge clk);
      apb.write_ok(ADDR_CTRL, 32'h0);
      repeat (20) @(negedge clk);
      when = $sformatf("commit held %0d cycles under DP_RESET", holds[round]);
      apb.read_ok(ADDR_IRQ_STATUS, data);
      $display("%s: IRQ_STATUS 0x%03h", when, data);
      expect_read_deferred(ADDR_IRQ_STATUS, 32'(1 << IRQ_PARAM_SWITCH), 32'hFFFF_FFFF, when);
      apb.read_ok(ADDR_TMCC_INFO, data);
      $display("%s: TMCC_INFO 0x%04h", when, data);
      // epoch 1, the forced partial flag, no countdown pending
      expect_read_deferred(ADDR_TMCC_INFO, 32'h1000 | 32'(flags[round]) << 5 | 32'hF, 32'hF02F,
                           when);
      for (int l = 0; l < 3; l++) begin
        apb.read_ok(ADDR_TMCC_CURRENT_A + 16'(4 * l), data);
        $display("%s: TMCC_CURRENT_%s 0x%04h, forced 0x%04h", when, l == 0 ? "A" : l == 1 ? "B" :
                 "C", data, sets[round][l]);
        expect_read_deferred(ADDR_TMCC_CURRENT_A + 16'(4 * l), sets[round][l], 32'h0000_F377, when);
      end
      apb.expect_read(ADDR_STATUS, 32'h100, 32'h100);
    end
  endtask

  // The first output frame after a start gets its frame-start packet late,
  // because zk_rs sends packet 11 first, so that frame starts without an
  // epoch. A commit switch at the end of the first decoded frame must still
  // change banks at the next output frame, or raise CFG_SLOT_BANK.
  task automatic test_bank_first_switch(input bit ready);
    logic [31:0] irq_status, status, data;
    int first_frame, second_commit, output_start, limit, epoch;
    bit seen;
    string awaited;
    void'($value$plusargs("ts_delay=%d", output_delay));
    slot_check = 1'b1;
    content_check = 1'b1;
    partial_rx = 1'b1;
    if (expected.size() == 0) $fatal(1, "no expected packets for %s", test_name);
    sink.ready_percent = 80;
    // acceptance at GI 1/32 alone takes 32 symbols on the small build (doc/sync.rst)
    lock_symbols = 60;
    bring_up(1'b1, 1'b1, output_delay);
    check_mode_gi("after lock");
    first_frame = (symbol_now() / FRAME_SYMBOLS + 1) * FRAME_SYMBOLS;
    if (first_frame != FRAME_SYMBOLS)
      $fatal(1, "frame timing committed in symbol %0d, decoding must start at symbol %0d",
             symbol_now(), FRAME_SYMBOLS);
    apb.write_ok(ADDR_IRQ_STATUS, 32'hFFF);

    // bank 1 loaded and marked during the first decoded frame
    while (symbol_now() < first_frame + 1) repeat (2000) @(negedge clk);
    if (ready) begin
      apb.write_ok(WINDOW_SLOT_MAP, 32'd8192);
      foreach (slot_map[k]) apb.write_ok(WINDOW_SLOT_MAP + 16'h4, 32'(slot_map[k]));
      apb.write_ok(ADDR_SLOT_BANK, 32'h300);
      apb.expect_read(ADDR_SLOT_BANK, 32'h300);
      $display("bank 1 loaded with the map in use and marked ready for a commit by symbol %0d",
               symbol_now());
    end
    if (symbol_now() >= first_frame + 20)
      $fatal(1, "bank set-up ran to symbol %0d, past the commit due at %0d", symbol_now(),
             first_frame + 20);

    // the same forces again at symbol 20, so the switch falls at the frame's end
    while (symbol_now() < first_frame + 20) repeat (200) @(negedge clk);
    apb.read_ok(ADDR_TMCC_INFO, data);
    epoch = int'(data[15:12]);
    commit_frame(1'b1);
    second_commit = symbol_now();
    if (second_commit != first_frame + 20)
      $fatal(1, "second commit in symbol %0d, not %0d", second_commit, first_frame + 20);

    // the output frame of the next received frame
    output_start = first_frame + FRAME_SYMBOLS + output_delay;
    limit = output_start + 4;
    awaited = ready ? "SLOT_SWITCH" : "CFG_SLOT_BANK";
    seen = 1'b0;
    while (!seen) begin
      repeat (4000) @(negedge clk);
      poll_status(status);
      apb.read_ok(ADDR_IRQ_STATUS, irq_status);
      if (irq_status[IRQ_PARAM_SWITCH]) begin
        apb.read_ok(ADDR_TMCC_INFO, data);
        $display("PARAM_SWITCH by symbol %0d, TMCC_INFO 0x%04h", symbol_now(), data);
        apb.write_ok(ADDR_IRQ_STATUS, 32'(1 << IRQ_PARAM_SWITCH));
      end
      if (irq_status[IRQ_SLOT_SWITCH] || irq_status[IRQ_CFG_SLOT_BANK]) begin
        seen = 1'b1;
        $display("IRQ_STATUS 0x%03h at symbol %0d, output frame start due at symbol %0d",
                 irq_status, symbol_now(), output_start);
        if (symbol_now() < output_start - 1)
          $fatal(1, "slot-map bank event at symbol %0d, before the output frame at %0d",
                 symbol_now(), output_start);
        apb.read_ok(ADDR_TMCC_INFO, data);
        if (int'(data[15:12]) != (epoch + 1) % 16)
          $fatal(1, "TMCC_INFO 0x%04h at the bank event, epoch %0d before the commit", data,
                 epoch);
        apb.write_ok(ADDR_IRQ_STATUS,
                     irq_status & 32'((1 << IRQ_SLOT_SWITCH) | (1 << IRQ_CFG_SLOT_BANK)));
      end else if (symbol_now() > limit) begin
        apb.read_ok(ADDR_SLOT_BANK, data);
        chain_summary("no bank event");
        $fatal(1, "no %s by symbol %0d, output frame of the switch at %0d (SLOT_BANK 0x%03h)",
               awaited, symbol_now(), output_start, data);
      end
    end
    if (ready) begin
      if (!irq_status[IRQ_SLOT_SWITCH] || irq_status[IRQ_CFG_SLOT_BANK])
        $fatal(1, "IRQ_STATUS 0x%03h with bank 1 ready, SLOT_SWITCH alone expected", irq_status);
      apb.read_ok(ADDR_SLOT_BANK, data);
      if (data != 32'h201) $fatal(1, "SLOT_BANK 0x%03h after the switch, 0x201 expected", data);
    end else begin
      if (!irq_status[IRQ_CFG_SLOT_BANK] || irq_status[IRQ_SLOT_SWITCH])
        $fatal(1, "IRQ_STATUS 0x%03h with no bank ready, CFG_SLOT_BANK alone expected",
               irq_status);
      apb.read_ok(ADDR_SLOT_BANK, data);
      if (data != 32'h000) $fatal(1, "SLOT_BANK 0x%03h with no bank ready, 0 expected", data);
    end
    $display("SLOT_BANK 0x%03h after the output frame of the switch", data);

    wait_compared();
    apb.read_ok(ADDR_IRQ_STATUS, irq_status);
    if (irq_status[IRQ_SLOT_SWITCH] || irq_status[IRQ_CFG_SLOT_BANK])
      $fatal(1, "a second slot-map bank event by symbol %0d (IRQ_STATUS 0x%03h)", symbol_now(),
             irq_status);
    apb.expect_read(ADDR_SLOT_BANK, data);
  endtask

  // forced frame timing and partial reception committed with 0x3 before the
  // samples flow, and the release written with 0x0 at a known sample, whose
  // first window has the index that held.txt gives from the zk_sync model
  task automatic test_commit_under_reset_frame();
    int fd, release_sample, index, refused, prune_from;
    logic [31:0] status;
    fd = $fopen("held.txt", "r");
    if (fd == 0 || $fscanf(fd, "%d %d", release_sample, index) != 2)
      $fatal(1, "held.txt unreadable");
    $fclose(fd);
    hier_read();
    hier_check = 1'b1;
    vit_watch = 1'b1;
    hier_frame_forced = 1'b1;
    slot_check = 1'b0;
    partial_rx = 1'b1;
    sink.ready_percent = 80;
    pacing_watch = 1'b1;
    pacing_step_defer = 1'b1;

    reset_block(10);
    repeat (3) @(negedge clk);
    load_tables(refused);
    for (int l = 0; l < 3; l++) apb.write_ok(ADDR_FORCE_LAYER_A + 16'(4 * l), hier_words[l]);
    hier_load_map(0, 1'b1);
    apb.write_ok(ADDR_TS_START_DELAY, 32'(hier_delay));
    ts_delay_set = hier_delay;
    apb.write_ok(ADDR_IRQ_ENABLE, 32'hFFF);
    apb.write_ok(ADDR_FORCE_CTRL, force_word(1'b1, index));
    apb.write_ok(ADDR_CTRL, 32'h3);
    $display("forces with FRAME_EN (index %0d) and PARTIAL_RX committed under DP_RESET", index);

    // the first sample taken after the release is sample release_sample
    player.start(spacing);
    do player.sync_to(2); while (player.played < release_sample);
    if (player.played != release_sample)
      $fatal(1, "release at sample %0d, not %0d", player.played, release_sample);
    apb.write_ok(ADDR_CTRL, 32'h0);
    $display("released with 0x0 at sample %0d, symbol %0d", release_sample, symbol_now());
    // the windows before the first boundary are collected whole
    expect_pacing_step(-1);

    // the set with partial_rx takes effect at the first boundary of the forced timing
    prune_from = (symbol_now() / FRAME_SYMBOLS + 1) * FRAME_SYMBOLS + 8;
    fork
      forever begin
        repeat (20000) @(negedge clk);
        if (symbol_now() >= prune_from && !dut.prune)
          $fatal(1, "no pruning at symbol %0d under the committed PARTIAL_RX", symbol_now());
      end
    join_none

    // Start-up window moves can fall between the first two frame starts, and
    // each moves the second by its samples on top of the pruning step.
    fork
      begin
        wait (hier_moves_at_frame.size() >= 2);
        pacing_step_moves = hier_moves_at_frame[1] - hier_moves_at_frame[0];
        $display("window moves of %0d samples between the first two frame starts",
                 pacing_step_moves);
      end
    join_none

    hier_stream(0);
    apb.read_ok(ADDR_STATUS, status);
    if (status[STATUS_FRAME_LOCK])
      $fatal(1, "STATUS 0x%03h shows FRAME_LOCK under forced frame timing", status);
    if (symbol_now() < prune_from) $fatal(1, "run ended before pruning was checked");
    if (rs_packets[1] != 0 || rs_packets[2] != 0)
      $fatal(1, "B and C decoded in partial reception (%0d and %0d packets)", rs_packets[1],
             rs_packets[2]);
    if (hier_nulled == 0) $fatal(1, "no slot of B or C compared as a null");
    if (hier_aligned_at > hier_must_from)
      $fatal(1, "compared from expected packet %0d, not %0d", hier_aligned_at, hier_must_from);
    hier_step_done();
  endtask
