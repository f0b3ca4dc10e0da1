  // SP phase search with the segment layouts unknown until the TMCC set is acquired

  // SP lock count 1, the others at their reset value
  localparam logic [31:0] SP_UNKNOWN_HYSTERESIS = 32'h4144;
  // a frame and a half
  localparam int SP_UNKNOWN_WATCH_SYMBOLS = 306;

  // mode and GI forced and nothing else, FORCE_LAYER left at its reset value
  task automatic sp_unknown_release(input bit hysteresis);
    int refused;
    logic [31:0] force_ctrl;
    reset_block(10);
    repeat (3) @(negedge clk);
    load_tables(refused);
    if (hysteresis) apb.write_ok(ADDR_LOCK_HYSTERESIS, SP_UNKNOWN_HYSTERESIS);
    apb.write_ok(ADDR_TS_START_DELAY, 32'(hier_delay));
    ts_delay_set = hier_delay;
    apb.write_ok(ADDR_IRQ_ENABLE, 32'hFFF);
    hier_tmcc_params = 1'b1;
    force_ctrl = force_word(1'b0, 0);
    if (force_ctrl[FORCE_PARAMS_EN] || force_ctrl[FORCE_FRAME_EN] || force_ctrl[31:8] != 0)
      $fatal(1, "FORCE_CTRL 0x%08h forces more than mode and GI", force_ctrl);
    apb.write_ok(ADDR_FORCE_CTRL, force_ctrl);
    apb.write_ok(ADDR_CTRL, 32'h2);
    player.start(spacing);
    $display("released at symbol %0d with FORCE_CTRL 0x%02h, LOCK_HYSTERESIS 0x%04h", symbol_now(),
             force_ctrl, hysteresis ? SP_UNKNOWN_HYSTERESIS : 32'h4444);
  endtask

  // LOCK_LOST reported with STATUS before hier_irq fails on it
  task automatic sp_unknown_irq(output logic [31:0] status, output logic [31:0] irq_status);
    poll_status(status);
    apb.read_ok(ADDR_IRQ_STATUS, irq_status);
    if (irq_status[IRQ_LOCK_LOST])
      $fatal(1, "LOCK_LOST by symbol %0d, cycle %0d (IRQ_STATUS 0x%03h, STATUS 0x%03h)",
             symbol_now(), cycle, irq_status, status);
    hier_irq(irq_status);
  endtask

  // one coherent segment: SP lock within SP_LOCK_SYMBOLS of the offset lock and
  // never lost; no coherent segment: SP lock never set
  task automatic test_hier_sp_unknown();
    logic [31:0] status, irq_status, data, want;
    int offset_symbol, sp_symbol, packets[2];
    bit coherent, locked, switched;
    coherent = test_name == "hier_sp_unknown_one_coherent";
    slot_check = 1'b1;
    sink.ready_percent = 80;
    sp_unknown_release(coherent);

    offset_acquire();
    offset_symbol = symbol_now();

    // the releasing commit switches at once to the set in use, epoch 1
    sp_unknown_irq(status, irq_status);
    if (!irq_status[IRQ_PARAM_SWITCH])
      $fatal(1, "no PARAM_SWITCH from the releasing commit (IRQ_STATUS 0x%03h)", irq_status);
    apb.read_ok(ADDR_TMCC_INFO, data);
    if (data[15:12] != 4'd1) $fatal(1, "TMCC_INFO 0x%04h after the releasing commit", data);

    // SP phase, frame lock and the set from the TMCC
    sp_symbol = -1;
    locked = 1'b0;
    switched = 1'b0;
    while (!switched) begin
      repeat (1000) @(negedge clk);
      sp_unknown_irq(status, irq_status);
      if (!status[STATUS_GI_LOCK] || !status[STATUS_OFFSET_LOCK])
        $fatal(1, "GI or offset lock low at symbol %0d (STATUS 0x%03h)", symbol_now(), status);
      if (coherent) begin
        if (status[STATUS_SP_LOCK] && sp_symbol < 0) begin
          sp_symbol = symbol_now();
          $display("SP_LOCK at symbol %0d, %0d symbols after OFFSET_LOCK", sp_symbol,
                   sp_symbol - offset_symbol);
        end
        if (sp_symbol < 0 && symbol_now() > offset_symbol + SP_LOCK_SYMBOLS)
          $fatal(1, "no SP_LOCK within %0d symbols of OFFSET_LOCK at symbol %0d (STATUS 0x%03h)",
                 SP_LOCK_SYMBOLS, offset_symbol, status);
        if (sp_symbol >= 0 && !status[STATUS_SP_LOCK])
          $fatal(1, "SP_LOCK fell at symbol %0d, cycle %0d, set at symbol %0d (STATUS 0x%03h)",
                 symbol_now(), cycle, sp_symbol, status);
      end else if (status[STATUS_SP_LOCK]) begin
        $fatal(1, "SP_LOCK at symbol %0d, cycle %0d, %0d symbols after OFFSET_LOCK, in a signal without SP (STATUS 0x%03h)",
               symbol_now(), cycle, symbol_now() - offset_symbol, status);
      end
      if (irq_status[IRQ_FRAME_LOCK]) begin
        if (!status[STATUS_FRAME_LOCK]) $fatal(1, "FRAME_LOCK interrupt without STATUS.FRAME_LOCK");
        if (symbol_now() % FRAME_SYMBOLS < FRAME_LOCK_FIRST_INDEX ||
            symbol_now() % FRAME_SYMBOLS > FRAME_LOCK_LAST_INDEX)
          $fatal(1, "FRAME_LOCK at symbol %0d, index %0d", symbol_now(),
                 symbol_now() % FRAME_SYMBOLS);
        locked = 1'b1;
        $display("FRAME_LOCK interrupt at symbol %0d", symbol_now());
      end
      if (irq_status[IRQ_PARAM_SWITCH]) begin
        if (!locked) $fatal(1, "PARAM_SWITCH before FRAME_LOCK at symbol %0d", symbol_now());
        hier_expect_boundary("PARAM_SWITCH of the acquired set");
        hier_expect_layers(ADDR_TMCC_CURRENT_A, hier_words, "TMCC_CURRENT");
        apb.read_ok(ADDR_TMCC_INFO, data);
        if (data[3:0] != 4'hF || data[5] != hier_partial || data[15:12] != 4'd2)
          $fatal(1, "TMCC_INFO 0x%04h after the acquisition, epoch 2 expected", data);
        switched = 1'b1;
        $display("PARAM_SWITCH at symbol %0d, TMCC_CURRENT and TMCC_INFO 0x%04h as sent",
                 symbol_now(), data);
      end
      if (!locked && symbol_now() > 2 * FRAME_SYMBOLS + FRAME_LOCK_LAST_INDEX)
        $fatal(1, "no frame lock by symbol %0d (STATUS 0x%03h)", symbol_now(), status);
      if (symbol_now() > 3 * FRAME_SYMBOLS + 3)
        $fatal(1, "no PARAM_SWITCH by symbol %0d (STATUS 0x%03h)", symbol_now(), status);
    end

    // the layers against the model, LOCK_LOST watched by hier_irq
    hier_stream(0);
    packets = '{0, 0};
    for (int k = hier_aligned_at; k < hier_limit; k++)
      if (hier_care[k] == 1 && hier_expected[k].user[1:0] < 2'd2)
        packets[hier_expected[k].user[1:0]]++;
    $display("packets compared: %0d of layer A, %0d of layer B", packets[0], packets[1]);
    if (packets[0] == 0 || (hier_layer_used(1) && packets[1] == 0))
      $fatal(1, "a layer has no compared packet");
    if (symbol_now() < offset_symbol + SP_UNKNOWN_WATCH_SYMBOLS)
      $fatal(1, "run ended at symbol %0d, SP lock watched up to symbol %0d", symbol_now(),
             offset_symbol + SP_UNKNOWN_WATCH_SYMBOLS);

    // registers at the end
    want = 32'h10B | (32'(coherent) << STATUS_SP_LOCK) | 32'(case_gi) << 6 |
        32'(case_mode - 1) << 4;
    apb.read_ok(ADDR_STATUS, data);
    if (data != want)
      $fatal(1, "STATUS 0x%03h at symbol %0d, cycle %0d, 0x%03h expected", data, symbol_now(),
             cycle, want);
    apb.read_ok(ADDR_TMCC_INFO, data);
    if (data[15:12] != 4'd2) $fatal(1, "TMCC_INFO 0x%04h at the end, epoch 2 expected", data);
    hier_expect_layers(ADDR_TMCC_CURRENT_A, hier_words, "TMCC_CURRENT");
    hier_irq(irq_status);
    if (irq_status[IRQ_PARAM_SWITCH] || irq_status[IRQ_FRAME_LOCK])
      $fatal(1, "IRQ_STATUS 0x%03h at the end", irq_status);
    $display("SP lock watched from OFFSET_LOCK at symbol %0d to symbol %0d: %s", offset_symbol,
             symbol_now(), coherent ? $sformatf("set at symbol %0d and held", sp_symbol) :
             "never set");
  endtask
