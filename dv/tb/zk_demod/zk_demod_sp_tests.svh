  // SP phase search beside differential segments

  // The SP search starts with the symbol of the offset lock, and two more
  // decisions that follow the SP phase set the lock (doc/pilot.rst, SP phase).
  // Two symbols are added for the polling and the decision latency.
  localparam int SP_LOCK_SYMBOLS = 4;
  // the second sync word is complete at index 16 of a frame
  localparam int FRAME_LOCK_FIRST_INDEX = 16;
  localparam int FRAME_LOCK_LAST_INDEX = 19;

  // locks with mode, GI and parameters forced, then both layers from their
  // packet 11 of the first decoded multiplex frame
  task automatic test_hier_sp();
    logic [31:0] status, irq_status, data;
    int offset_symbol, frame_symbol, compared_layer[2];
    bit frame_locked;
    slot_check = 1'b1;
    sink.ready_percent = 80;
    hier_release(1'b1);

    // GI and offset: no integer report, CFO within half a carrier of 0
    offset_acquire();
    offset_symbol = symbol_now();

    // SP phase
    do begin
      repeat (200) @(negedge clk);
      poll_status(status);
      if (!status[STATUS_GI_LOCK] || !status[STATUS_OFFSET_LOCK])
        $fatal(1, "GI or offset lock fell at symbol %0d before SP lock (STATUS 0x%03h)",
               symbol_now(), status);
      if (symbol_now() > offset_symbol + SP_LOCK_SYMBOLS)
        $fatal(1, "no SP_LOCK within %0d symbols of OFFSET_LOCK at symbol %0d (STATUS 0x%03h)",
               SP_LOCK_SYMBOLS, offset_symbol, status);
    end while (!status[STATUS_SP_LOCK]);
    $display("SP_LOCK at symbol %0d, %0d symbols after OFFSET_LOCK", symbol_now(),
             symbol_now() - offset_symbol);

    // the releasing commit is the one switch, made at once
    hier_irq(irq_status);
    if (!irq_status[IRQ_PARAM_SWITCH])
      $fatal(1, "no PARAM_SWITCH from the releasing commit (IRQ_STATUS 0x%03h)", irq_status);
    apb.read_ok(ADDR_TMCC_INFO, data);
    if (data[15:12] != 4'd1 || data[5] != hier_partial)
      $fatal(1, "TMCC_INFO 0x%04h after the releasing commit", data);

    // frame timing from the TMCC
    frame_locked = 1'b0;
    while (!frame_locked) begin
      repeat (1000) @(negedge clk);
      poll_status(status);
      hier_irq(irq_status);
      if (irq_status[IRQ_PARAM_SWITCH])
        $fatal(1, "PARAM_SWITCH at symbol %0d under forced parameters", symbol_now());
      if (irq_status[IRQ_FRAME_LOCK]) begin
        frame_symbol = symbol_now();
        if (!status[STATUS_FRAME_LOCK])
          $fatal(1, "FRAME_LOCK interrupt without STATUS.FRAME_LOCK");
        if (frame_symbol % FRAME_SYMBOLS < FRAME_LOCK_FIRST_INDEX ||
            frame_symbol % FRAME_SYMBOLS > FRAME_LOCK_LAST_INDEX)
          $fatal(1, "FRAME_LOCK at symbol %0d, index %0d", frame_symbol,
                 frame_symbol % FRAME_SYMBOLS);
        frame_locked = 1'b1;
        $display("FRAME_LOCK interrupt at symbol %0d", frame_symbol);
      end
      // the sync words of the first whole frame after the offset lock and of the next
      if (symbol_now() > 2 * FRAME_SYMBOLS + FRAME_LOCK_LAST_INDEX)
        $fatal(1, "no frame lock by symbol %0d (STATUS 0x%03h)", symbol_now(), status);
    end

    // both layers against the model
    hier_stream(0);
    compared_layer = '{0, 0};
    for (int k = hier_aligned_at; k < hier_limit; k++)
      if (hier_care[k] == 1 && hier_expected[k].user[1:0] < 2'd2)
        compared_layer[hier_expected[k].user[1:0]]++;
    $display("packets compared: %0d of layer A, %0d of layer B", compared_layer[0],
             compared_layer[1]);
    if (compared_layer[0] == 0 || compared_layer[1] == 0)
      $fatal(1, "a layer has no compared packet");

    // registers at the end
    apb.read_ok(ADDR_STATUS, data);
    if (data != (32'h10F | 32'(case_gi) << 6 | 32'(case_mode - 1) << 4))
      $fatal(1, "STATUS 0x%03h at the end, every lock expected", data);
    apb.read_ok(ADDR_TMCC_INFO, data);
    if (data[15:12] != 4'd1 || data[5] != hier_partial)
      $fatal(1, "TMCC_INFO 0x%04h at the end, epoch 1 expected", data);
    hier_expect_layers(ADDR_TMCC_CURRENT_A, hier_words, "TMCC_CURRENT");
    hier_irq(irq_status);
    if (irq_status[IRQ_PARAM_SWITCH] || irq_status[IRQ_FRAME_LOCK])
      $fatal(1, "IRQ_STATUS 0x%03h at the end", irq_status);
  endtask
