  // countdown switch that restarts layer A, the only layer the small build
  // runs, with bank 1 of the slot map loaded for it

  localparam int RESTART_FIRST_PACKET = 11;
  localparam int RESTART_POLL_CLOCKS = 16;
  localparam logic [15:0] ADDR_TS_LATE_A = ADDR_COUNT_BASE + 16'h000C;

  // from switch.txt: the first multiplex frame of the new set, the OFDM
  // frame that opens with it, and both sets
  int          restart_first_new;
  int          restart_switch_frame;
  logic [31:0] restart_words_old[3];
  logic [31:0] restart_words_new[3];
  int          restart_map[$];
  // A's packet index of every slot in the new map, -1 in a null slot
  int          restart_packet[$];
  int          restart_a_packets;

  // scoreboard
  int          restart_failures = 0;
  bit          restart_watch = 1'b0;
  bit          restart_done = 1'b0;
  int          restart_multiplex = -1;
  int          restart_wrong = 0;
  int          restart_sent = 0;
  int          restart_late = 0;
  int          restart_whole = 0;
  longint      restart_slot0_cycle = -1;
  longint      restart_last_old_cycle = -1;

  // listed here and failed at the end, so that the frames are still compared
  task automatic restart_fail(input string what);
    $display("%s", what);
    restart_failures++;
  endtask

  function automatic expected_t late_null();
    expected_t packet;
    packet.user = 3'd7;
    foreach (packet.data[k]) packet.data[k] = 8'hFF;
    packet.data[0] = 8'h47;
    packet.data[1] = 8'h1F;
    packet.data[3] = 8'h10;
    return packet;
  endfunction

  task automatic restart_read();
    int fd, n, value;
    fd = $fopen("switch.txt", "r");
    if (fd == 0) $fatal(1, "cannot open switch.txt");
    n = $fscanf(fd, "%d %d %h %h %h %h %h %h", restart_first_new, restart_switch_frame,
                restart_words_old[0], restart_words_old[1], restart_words_old[2],
                restart_words_new[0], restart_words_new[1], restart_words_new[2]);
    if (n != 8) $fatal(1, "switch.txt: %0d fields", n);
    $fclose(fd);
    fd = $fopen("slotmap_new.txt", "r");
    if (fd == 0) $fatal(1, "cannot open slotmap_new.txt");
    while ($fscanf(fd, "%d\n", value) == 1) restart_map.push_back(value);
    $fclose(fd);
    if (restart_map.size() != slots)
      $fatal(1, "slotmap_new.txt has %0d entries, not %0d", restart_map.size(), slots);
    if (expected.size() != 2 * slots)
      $fatal(1, "%0d expected packets, two frames of %0d wanted", expected.size(), slots);
    n = 0;
    foreach (restart_map[k]) begin
      restart_packet.push_back(restart_map[k] == 0 ? n : -1);
      if (restart_map[k] == 0) n++;
    end
    restart_a_packets = n;
    $display("switch at OFDM frame %0d, multiplex frame %0d the first of the new set, %0d packets of A in the new map",
             restart_switch_frame, restart_first_new, n);
  endtask

  task automatic restart_mismatch(input string what, input int slot, input expected_t got,
                                  input expected_t want);
    if (restart_wrong < 32) begin
      $display("scoreboard: multiplex frame %0d slot %0d (%s) at cycle %0d", restart_multiplex,
               slot, what, cycle);
      $display("  expected %s", header(want));
      $display("  seen     %s", header(got));
    end
    restart_wrong++;
  endtask

  // Output frames are whole, so the output index gives the slot. The
  // multiplex frame of an output frame is taken from the symbol in which its
  // slot 0 leaves: the received frame that started it, less one.
  task automatic restart_packet_check(input expected_t got, input longint first_cycle);
    int slot, index;
    longint symbol;
    expected_t want;
    if (!restart_watch || restart_done) return;
    slot = out_index % slots;
    if (slot == 0) begin
      symbol = first_symbol + sample_at(first_cycle) / symbol_samples;
      restart_multiplex = int'((symbol - ts_delay_set) / FRAME_SYMBOLS) - 1;
      $display("output frame of multiplex frame %0d from packet %0d, symbol %0d", restart_multiplex,
               out_index, symbol);
      if (restart_multiplex == restart_first_new) restart_slot0_cycle = first_cycle;
    end
    if (restart_multiplex < 0) return;
    if (slot == slots - 1 && restart_multiplex == restart_first_new - 1)
      restart_last_old_cycle = first_cycle;

    // old map: a null slot carries a null, a slot of A a packet of A or a late null
    if (restart_multiplex < restart_first_new) begin
      if (slot_map[slot] == 3 ? got.user != 3'd3 : got.user[1:0] != 2'd0 && got.user != 3'd7) begin
        want.user = 3'(slot_map[slot]);
        want.data = got.data;
        restart_mismatch("old map", slot, got, want);
      end
      return;
    end

    // the first frame of the new set: A from its packet 11, late nulls before it
    if (restart_multiplex == restart_first_new) begin
      index = restart_packet[slot];
      want = index >= 0 && index < RESTART_FIRST_PACKET ? late_null() : expected[slot];
      if (!same(got, want))
        restart_mismatch(index < 0 ? "null slot" : $sformatf("packet %0d of A", index), slot, got,
                         want);
      else if (index >= RESTART_FIRST_PACKET) restart_sent++;
      else if (index >= 0) restart_late++;
      return;
    end

    // the frame after it, whole
    if (restart_multiplex == restart_first_new + 1) begin
      if (!same(got, expected[slots+slot]))
        restart_mismatch(restart_packet[slot] < 0 ? "null slot" :
                         $sformatf("packet %0d of A", restart_packet[slot]), slot, got,
                         expected[slots+slot]);
      else restart_whole++;
      if (slot == slots - 1) restart_done = 1'b1;
      return;
    end
    restart_done = 1'b1;
  endtask

  // interrupt status, cleared once read; events that must never come fail
  task automatic restart_irq(output logic [31:0] status);
    apb.read_ok(ADDR_IRQ_STATUS, status);
    if (status != 0) apb.write_ok(ADDR_IRQ_STATUS, status);
    if (status[IRQ_LOCK_LOST] || status[IRQ_PARAM_MISMATCH] || status[IRQ_SYMBOL_OVERRUN] ||
        status[IRQ_TS_DROP] || status[IRQ_CFG_TMCC_CODE] || status[IRQ_CFG_TDI_REGION])
      $fatal(1, "IRQ_STATUS 0x%03h at symbol %0d", status, symbol_now());
  endtask

  task automatic restart_expect_layers(input logic [15:0] base, input logic [31:0] words[3],
                                       input string what);
    logic [31:0] data;
    for (int l = 0; l < 3; l++) begin
      apb.read_ok(base + 16'(4 * l), data);
      if (data[15:0] != words[l][15:0])
        $fatal(1, "%s of layer %0d reads 0x%04h at symbol %0d, the model sent 0x%04h", what, l,
               data[15:0], symbol_now(), words[l][15:0]);
    end
  endtask

  // Forced timing and parameters from frame 1, handed back to the TMCC in
  // its symbol 4. The sync search then finds frame 1's sync word and locks
  // at frame 2's, early enough to follow the countdown to the switch at
  // frame 6. Bank 1 gets the new map during frame 2.
  task automatic test_bank_countdown_restart();
    logic [31:0] irq_status, data, force_ctrl;
    int refused, first_frame, prior_epoch, bank_errors, param_switches, output_start, handback;
    int late;
    bit loaded, switched, banked, overdue;
    longint switch_cycle;
    int switch_symbol;
    void'($value$plusargs("ts_delay=%d", output_delay));
    restart_read();
    partial_rx = 1'b1;
    sink.ready_percent = 80;
    lock_symbols = 60;

    // the broadcast's set forced, so the TMCC finds the set in use
    reset_block(10);
    repeat (3) @(negedge clk);
    load_tables(refused);
    for (int l = 0; l < 3; l++)
      apb.write_ok(ADDR_FORCE_LAYER_A + 16'(4 * l), restart_words_old[l]);
    apb.write_ok(ADDR_FORCE_CTRL, force_word(1'b0, 0));
    apb.write_ok(ADDR_TS_START_DELAY, 32'(output_delay));
    ts_delay_set = output_delay;
    apb.write_ok(ADDR_CTRL, 32'h2);
    player.start(spacing);
    wait_locks(lock_symbols);
    commit_frame(1'b1);
    check_mode_gi("after lock");
    first_frame = (symbol_now() / FRAME_SYMBOLS + 1) * FRAME_SYMBOLS;
    if (first_frame != FRAME_SYMBOLS)
      $fatal(1, "frame timing committed in symbol %0d, decoding must start at symbol %0d",
             symbol_now(), FRAME_SYMBOLS);
    apb.write_ok(ADDR_IRQ_STATUS, 32'hFFF);
    restart_watch = 1'b1;

    // hand-back in frame 1
    while (symbol_now() < FRAME_SYMBOLS + 4) repeat (200) @(negedge clk);
    force_ctrl = force_word(1'b0, 0);
    force_ctrl[FORCE_PARAMS_EN] = 1'b0;
    apb.write_ok(ADDR_FORCE_CTRL, force_ctrl);
    apb.write_ok(ADDR_CTRL, 32'h2);
    handback = symbol_now();
    if (handback >= FRAME_SYMBOLS + 12)
      $fatal(1, "hand-back in symbol %0d, after index 11 of frame 1", handback);
    $display("FORCE_CTRL 0x%05h committed in symbol %0d, frame timing and parameters to the TMCC",
             force_ctrl, handback);

    // up to the countdown switch
    loaded = 1'b0;
    switched = 1'b0;
    bank_errors = 0;
    param_switches = 0;
    prior_epoch = -1;
    while (!switched) begin
      repeat (20000) @(negedge clk);
      restart_irq(irq_status);
      if (irq_status[IRQ_FRAME_LOCK]) $display("FRAME_LOCK at symbol %0d", symbol_now());
      if (irq_status[IRQ_SLOT_SWITCH])
        $fatal(1, "SLOT_SWITCH at symbol %0d, before the countdown switch", symbol_now());
      if (irq_status[IRQ_CFG_SLOT_BANK]) begin
        bank_errors++;
        $display("CFG_SLOT_BANK at symbol %0d", symbol_now());
      end
      if (!loaded && symbol_now() >= 2 * FRAME_SYMBOLS + 2) begin
        apb.write_ok(WINDOW_SLOT_MAP, 32'd8192);
        foreach (restart_map[k]) apb.write_ok(WINDOW_SLOT_MAP + 16'h4, 32'(restart_map[k]));
        apb.write_ok(ADDR_SLOT_BANK, 32'h100);
        apb.expect_read(ADDR_SLOT_BANK, 32'h100);
        if (symbol_now() >= 3 * FRAME_SYMBOLS)
          $fatal(1, "bank 1 loaded by symbol %0d, after frame 2", symbol_now());
        loaded = 1'b1;
        $display("bank 1 loaded with the new map and marked for the countdown by symbol %0d",
                 symbol_now());
      end
      if (irq_status[IRQ_PARAM_SWITCH]) begin
        apb.read_ok(ADDR_TMCC_INFO, data);
        $display("PARAM_SWITCH by symbol %0d, TMCC_INFO 0x%04h", symbol_now(), data);
        if (symbol_now() + 2 >= restart_switch_frame * FRAME_SYMBOLS) begin
          hier_expect_boundary("PARAM_SWITCH of the countdown");
          restart_expect_layers(ADDR_TMCC_CURRENT_A, restart_words_new,
                                "TMCC_CURRENT after the switch");
          if (int'(data[15:12]) != (prior_epoch + 1) % 16 || data[3:0] != 4'hF)
            $fatal(1, "TMCC_INFO 0x%04h after the switch, epoch %0d before it", data, prior_epoch);
          switched = 1'b1;
        end else begin
          param_switches++;
        end
      end
      if (!switched) begin
        apb.read_ok(ADDR_TMCC_INFO, data);
        prior_epoch = int'(data[15:12]);
        if (symbol_now() / FRAME_SYMBOLS == restart_switch_frame - 1 &&
            symbol_now() % FRAME_SYMBOLS > 40) begin
          restart_expect_layers(ADDR_TMCC_CURRENT_A, restart_words_old, "TMCC_CURRENT");
          restart_expect_layers(ADDR_TMCC_NEXT_A, restart_words_new, "TMCC_NEXT");
        end
        if (symbol_now() > restart_switch_frame * FRAME_SYMBOLS + 3)
          $fatal(1, "no PARAM_SWITCH by symbol %0d, the countdown ends with frame %0d",
                 symbol_now(), restart_switch_frame - 1);
      end
    end
    if (!loaded) $fatal(1, "bank 1 not loaded before the switch");
    // the hand-back is a commit of the set in use, which the TMCC then reads unchanged
    if (param_switches != 1)
      restart_fail($sformatf("%0d PARAM_SWITCH events from the hand-back to the countdown, one expected",
                             param_switches));
    // the commit's switch finds no bank ready for its source, and bank 1 keeps its mark
    if (bank_errors != 1)
      restart_fail($sformatf("%0d CFG_SLOT_BANK events after the hand-back, one expected",
                             bank_errors));
    apb.expect_read(ADDR_SLOT_BANK, 32'h100);
    apb.write_ok(ADDR_TS_LATE_A, 32'h0);
    $display("countdown PARAM_SWITCH at symbol %0d, TMCC_CURRENT as sent, SLOT_BANK 0x100, TS_LATE of A cleared",
             symbol_now());

    // the bank change at slot 0 of the output frame of the new epoch
    output_start = restart_switch_frame * FRAME_SYMBOLS + output_delay;
    banked = 1'b0;
    overdue = 1'b0;
    switch_cycle = -1;
    switch_symbol = -1;
    while (!restart_done) begin
      repeat (banked || overdue ? 20000 : RESTART_POLL_CLOCKS) @(negedge clk);
      restart_irq(irq_status);
      if (irq_status[IRQ_PARAM_SWITCH])
        $fatal(1, "PARAM_SWITCH at symbol %0d after the countdown switch", symbol_now());
      if (irq_status[IRQ_CFG_SLOT_BANK])
        restart_fail($sformatf("CFG_SLOT_BANK at symbol %0d with bank 1 ready for the countdown",
                               symbol_now()));
      if (irq_status[IRQ_SLOT_SWITCH]) begin
        apb.read_ok(ADDR_SLOT_BANK, data);
        $display("IRQ_STATUS 0x%03h, SLOT_BANK 0x%03h at symbol %0d (+%0d samples), cycle %0d",
                 irq_status, data, symbol_now(), player.played % symbol_samples, cycle);
        if (banked) restart_fail("a second SLOT_SWITCH");
        if (irq_status != 32'(1 << IRQ_SLOT_SWITCH) || data != 32'h001)
          restart_fail("SLOT_SWITCH alone and SLOT_BANK 0x001 expected");
        if (switch_cycle < 0) begin
          switch_cycle  = cycle;
          switch_symbol = symbol_now();
        end
        banked = 1'b1;
      end
      if (!banked && !overdue && symbol_now() >= output_start + 6) begin
        apb.read_ok(ADDR_SLOT_BANK, data);
        restart_fail($sformatf(
                     "no SLOT_SWITCH six symbols into the output frame from symbol %0d, SLOT_BANK 0x%03h",
                     output_start, data));
        overdue = 1'b1;
      end
      if (symbol_now() >= first_symbol + sample_count / symbol_samples - 1) begin
        chain_summary("at the last symbol of the run");
        $fatal(1, "the compared frames did not come out (multiplex frame %0d under way)",
               restart_multiplex);
      end
    end

    // the slot and counters
    chain_summary("compared frames out");
    apb.read_ok(ADDR_TS_LATE_A, data);
    late = int'(data);
    apb.read_ok(ADDR_SLOT_BANK, data);
    $display("multiplex frame %0d: %0d of A's packets %0d to %0d equal to the model, %0d late nulls before them; frame %0d: %0d of %0d slots equal; TS_LATE of A %0d, SLOT_BANK 0x%03h",
             restart_first_new, restart_sent, RESTART_FIRST_PACKET, restart_a_packets - 1,
             restart_late, restart_first_new + 1, restart_whole, slots, late, data);
    if (data != 32'h001) restart_fail("SLOT_BANK 0x001 expected at the end");
    if (restart_slot0_cycle < 0 || restart_last_old_cycle < 0)
      $fatal(1, "output frames of multiplex frames %0d and %0d not both seen",
             restart_first_new - 1, restart_first_new);
    if (switch_cycle < 0) begin
      restart_fail($sformatf("no SLOT_SWITCH by the end of multiplex frame %0d",
                             restart_first_new + 1));
    end else begin
      $display("SLOT_SWITCH seen at cycle %0d, symbol %0d; slot 0 of multiplex frame %0d left at cycle %0d, the slot before it at %0d",
               switch_cycle, switch_symbol, restart_first_new, restart_slot0_cycle,
               restart_last_old_cycle);
      if (switch_cycle <= restart_last_old_cycle ||
          switch_cycle > restart_slot0_cycle + 4 * RESTART_POLL_CLOCKS)
        restart_fail($sformatf("SLOT_SWITCH not at slot 0 of multiplex frame %0d",
                               restart_first_new));
    end
    if (late != 0)
      restart_fail($sformatf("TS_LATE of A reads %0d, no packet of A is late from the switch on",
                             late));
    if (restart_sent != restart_a_packets - RESTART_FIRST_PACKET ||
        restart_late != RESTART_FIRST_PACKET || restart_whole != slots)
      restart_fail($sformatf("scoreboard: %0d packets of A, %0d late nulls and %0d whole slots expected",
                             restart_a_packets - RESTART_FIRST_PACKET, RESTART_FIRST_PACKET, slots));
    if (restart_wrong != 0)
      restart_fail($sformatf("scoreboard: %0d slots differ from the model or the map",
                             restart_wrong));
    if (restart_failures != 0)
      $fatal(1, "%0d checks of the bank switch failed (listed above)", restart_failures);
  endtask
