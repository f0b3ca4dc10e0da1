  // partial-reception tests: layer A is the center segment alone, so the
  // small build decodes it and its TS is compared with the model's

  int          output_delay = 16;

  // written by the generator for an acquisition test
  int          expected_cfo;
  int          carrier_units;
  logic [31:0] expected_layer_word[3];

  // transfers between units, for the progress lines of a failing run
  longint transfers_cell = 0, transfers_fdi = 0, transfers_tdi = 0;
  longint transfers_llr = 0, transfers_byte = 0, transfers_packet = 0;

  always @(posedge clk) begin
    if (dut.cell_valid && dut.cell_ready) transfers_cell++;
    if (dut.fdi_valid && dut.fdi_ready) transfers_fdi++;
    if (dut.tdi_valid && dut.tdi_ready) transfers_tdi++;
    if (dut.llr_valid && dut.llr_ready) transfers_llr++;
    if (dut.byte_valid && dut.byte_ready) transfers_byte++;
    if (dut.pkt_valid && dut.pkt_ready) transfers_packet++;
  end

  task automatic show_transfers();
    $display("  transfers: cells %0d, zk_fdi %0d, zk_tdi %0d, LLR pairs %0d, decoded bytes %0d, RS bytes %0d; demap running %b, RS locked %b",
             transfers_cell, transfers_fdi, transfers_tdi, transfers_llr, transfers_byte,
             transfers_packet, dut.demap_running, dut.rs_locked);
  endtask

  task automatic read_acquire();
    int fd, n;
    fd = $fopen("acquire.txt", "r");
    if (fd == 0) $fatal(1, "cannot open acquire.txt");
    n = $fscanf(
        fd,
        "%d %d %h %h %h",
        expected_cfo,
        carrier_units,
        expected_layer_word[0],
        expected_layer_word[1],
        expected_layer_word[2]
    );
    if (n != 5) $fatal(1, "acquire.txt: %0d fields", n);
    $fclose(fd);
  endtask

  task automatic wait_compared();
    logic [31:0] status;
    int limit, next_summary;
    limit = first_symbol + int'((budget - 200000) / (longint'(symbol_samples) * spacing));
    if (limit > first_symbol + sample_count / symbol_samples - 1)
      limit = first_symbol + sample_count / symbol_samples - 1;
    next_summary = symbol_now() + 32;
    while (!compare_done) begin
      repeat (20000) @(negedge clk);
      poll_status(status);
      if (symbol_now() >= next_summary) begin
        chain_summary("progress");
        show_transfers();
        next_summary += 32;
      end
      if (symbol_now() >= limit) begin
        chain_summary("at the last symbol of the run");
        show_transfers();
        $fatal(1, "the compared packets did not come out (%0d compared)", compared);
      end
    end
    chain_summary("compared packets out");
    check_caught_up("end of the compared packets");
  endtask

  task automatic check_mode_gi(input string when);
    logic [31:0] status;
    apb.read_ok(ADDR_STATUS, status);
    if (status[5:4] != 2'(case_mode - 1) || status[7:6] != 2'(case_gi))
      $fatal(
          1,
          "%s: STATUS shows mode code %0d and GI code %0d, the signal has %0d and %0d",
          when,
          status[5:4],
          status[7:6],
          case_mode - 1,
          case_gi
      );
  endtask

  task automatic check_cfo(input string when, input int tolerance);
    logic [31:0] data;
    int error;
    apb.read_ok(ADDR_CFO, data);
    error = int'(data) - expected_cfo;
    $display("%s: CFO 0x%08h (%0d), %0d from the applied offset (%0d per carrier)", when, data,
             int'(data), error, carrier_units);
    if (error > tolerance || error < -tolerance)
      $fatal(1, "%s: CFO is %0d off the applied offset, more than %0d", when, error, tolerance);
  endtask

  // forced mode, GI, frame timing and parameters
  task automatic test_partial_main();
    void'($value$plusargs("ts_delay=%d", output_delay));
    slot_check = 1'b1;
    content_check = 1'b1;
    partial_rx = 1'b1;
    if (expected.size() == 0) $fatal(1, "no expected packets for %s", test_name);
    sink.ready_percent = 80;
    bring_up(1'b1, 1'b1, output_delay);
    check_mode_gi("after lock");
    wait_compared();
  endtask

  // nothing forced but the receive choice: mode, GI, integer offset, frame
  // and parameters are all found from the signal
  task automatic test_partial_acquire();
    logic [31:0] status, data;
    int refused, limit;
    void'($value$plusargs("ts_delay=%d", output_delay));
    read_acquire();
    slot_check = 1'b1;
    content_check = 1'b1;
    compare_any = 1'b1;
    if (expected.size() == 0) $fatal(1, "no expected packets for %s", test_name);
    sink.ready_percent = 80;
    reset_block(10);
    repeat (3) @(negedge clk);
    load_tables(refused);
    apb.write_ok(ADDR_FORCE_CTRL, 32'(1 << FORCE_PARTIAL_RX));
    apb.write_ok(ADDR_TS_START_DELAY, 32'(output_delay));
    apb.write_ok(ADDR_CTRL, 32'h2);
    player.start(spacing);
    $display("released with nothing forced at symbol %0d", symbol_now());

    // GI search, then the integer offset
    wait_locks(160);
    check_mode_gi("at GI and offset lock");

    // two sync words
    limit = symbol_now() + 2 * FRAME_SYMBOLS + 20;
    do begin
      repeat (5000) @(negedge clk);
      poll_status(status);
      if (symbol_now() > limit) $fatal(1, "no frame lock by symbol %0d", symbol_now());
    end while (!status[STATUS_FRAME_LOCK]);
    if (!status[STATUS_SP_LOCK]) $fatal(1, "frame lock without SP lock (STATUS 0x%03h)", status);
    check_cfo("at frame lock", carrier_units / 4);
    // the releasing commit was a switch of its own
    apb.write_ok(ADDR_IRQ_STATUS, 32'(1 << IRQ_PARAM_SWITCH));

    // the current set read in two frames is switched in at a boundary
    limit = symbol_now() + 3 * FRAME_SYMBOLS;
    do begin
      repeat (5000) @(negedge clk);
      poll_status(status);
      apb.read_ok(ADDR_IRQ_STATUS, data);
      if (symbol_now() > limit) $fatal(1, "no parameter switch by symbol %0d", symbol_now());
    end while (!data[IRQ_PARAM_SWITCH]);
    $display("parameter switch by symbol %0d", symbol_now());
    for (int l = 0; l < 3; l++)
      expect_read_deferred(ADDR_TMCC_CURRENT_A + 16'(4 * l), expected_layer_word[l], 32'hFFFF_FFFF,
                           "current set after the switch");
    apb.read_ok(ADDR_TMCC_INFO, data);
    if (!data[5]) $fatal(1, "TMCC_INFO 0x%04h has PARTIAL clear", data);
    check_mode_gi("after the parameter switch");

    wait_compared();
    check_cfo("at the end", carrier_units / 16);
  endtask
