  // counter kinds of doc/interface.rst, interrupt bits in zk_demod_mod_tests.svh
  localparam int COUNT_TS_DROPPED = 2;
  localparam int COUNT_TS_LATE = 3;

  // packet order against every transmitted frame in known.ts. Loose: each
  // error-free packet is a transmitted packet, in its own slot and later than
  // the one before. A frame that lost packets at the pool input
  // (order_early_frame) may send its later packets in earlier slots of the
  // same frame, never in later ones (doc/ts.rst, Slot rule). Strict, once
  // armed: every output packet equals the next transmitted one, nulls
  // included, from the first packet of a new frame (ORDER_WHOLE_FRAME) or
  // from the first decoded packet (ORDER_PART_FRAME), where a layer's slots of
  // that frame before its first packet may give late nulls, because decoding
  // entered the frame part way (doc/ts.rst).
  localparam int ORDER_WHOLE_FRAME = 1;
  localparam int ORDER_PART_FRAME = 2;
  bit order_on = 1'b0;
  int order_strict_armed = 0;
  int order_strict_after = -1;
  bit order_strict = 1'b0;
  bit [3:0] order_started = '0;
  int order_last = -1;
  int order_last_out = -1;
  int order_strict_first = -1;
  int order_strict_count = 0;
  int order_loose_count = 0;
  int order_early_frame = -1;
  int order_early_count = 0;
  int order_offset = 0;
  int order_sent[int];
  int order_layer_packets[4];

  function automatic int known_find(input expected_t p, input int from);
    for (int k = from; k < known.size(); k++) if (same(p, known[k])) return k;
    return -1;
  endfunction

  function automatic int known_frame(input int k);
    return known_first_frame + k / slots;
  endfunction

  // the first data packet of the frame that holds known[k]
  function automatic bit first_of_frame(input int k);
    for (int j = k - k % slots; j < k; j++) if (known[j].user != 3'd3) return 1'b0;
    return 1'b1;
  endfunction

  task automatic order_packet(input expected_t got);
    int k;
    if (!order_on) return;
    if (order_strict) begin
      k = order_last + (out_index - order_last_out);
      if (k >= known.size())
        $fatal(1, "order: output packet %0d is past the transmitted frames", out_index);
      if (got.user == 3'd7 && known[k].user != 3'd3 && !order_started[known[k].user[1:0]] &&
          known_frame(k) == known_frame(order_strict_first)) begin
        order_last = k;
        order_last_out = out_index;
        return;
      end
      if (!same(got, known[k])) begin
        report_mismatch(k % slots, got, known[k]);
        $fatal(1, "order: output packet %0d differs from packet %0d of frame %0d", out_index,
               k % slots, known_frame(k));
      end
      if (got.user[1:0] != 2'd3) order_started[got.user[1:0]] = 1'b1;
      if (got.user[1:0] != 2'd3) begin
        order_sent[known_frame(k)]++;
        order_layer_packets[got.user[1:0]]++;
      end
      order_last = k;
      order_last_out = out_index;
      order_strict_count++;
      return;
    end
    if (got.user != 3'd0 && got.user != 3'd1 && got.user != 3'd2) return;
    k = known_find(got, 0);
    if (k < 0) $fatal(1, "order: error-free packet %0d (%s) was never transmitted", out_index,
                      header(got));
    if (k <= order_last)
      $fatal(1, "order: packet %0d of frame %0d left again or out of order at output %0d",
             k % slots, known_frame(k), out_index);
    if (k % slots == out_index % slots) begin
      order_offset = out_index - k;
    end else if (known_frame(k) == order_early_frame && order_loose_count != 0 &&
                 out_index - order_offset < k && out_index - order_offset >= k - k % slots) begin
      order_early_count++;
    end else begin
      $fatal(1, "order: packet %0d of frame %0d left in slot %0d", k % slots, known_frame(k),
             out_index % slots);
    end
    if (known_frame(k) > order_strict_after &&
        (order_strict_armed == ORDER_PART_FRAME ||
         (order_strict_armed == ORDER_WHOLE_FRAME && first_of_frame(k)))) begin
      order_strict = 1'b1;
      order_started = '0;
      order_started[got.user[1:0]] = 1'b1;
      if (order_strict_armed == ORDER_WHOLE_FRAME) order_started = '1;
      order_strict_count = 1;
      order_strict_first = k;
      $display("order: exact from packet %0d of frame %0d at output %0d (cycle %0d)", k % slots,
               known_frame(k), out_index, cycle);
    end
    order_sent[known_frame(k)]++;
    order_layer_packets[got.user[1:0]]++;
    order_last = k;
    order_last_out = out_index;
    order_loose_count++;
  endtask

  function automatic int frame_data_packets(input int frame);
    int count;
    count = 0;
    for (int k = (frame - known_first_frame) * slots; k < (frame - known_first_frame + 1) * slots;
         k++)
      if (k >= 0 && k < known.size() && known[k].user != 3'd3) count++;
    return count;
  endfunction

  // run until the condition's count is reached, within a symbol limit
  task automatic wait_in_order(input int loose, input int strict, input int symbol_limit,
                            input string what);
    logic [31:0] status;
    while (order_loose_count < loose || order_strict_count < strict) begin
      repeat (20000) @(negedge clk);
      poll_status(status);
      if (symbol_now() >= symbol_limit) begin
        chain_summary("at the symbol limit");
        $fatal(1, "%s: %0d in-order and %0d exact packets by symbol %0d", what, order_loose_count,
               order_strict_count, symbol_now());
      end
    end
  endtask

  task automatic read_count(input int layer, input int kind, output logic [31:0] value);
    apb.read_ok(ADDR_COUNT_BASE + 16'(16 * layer + 4 * kind), value);
  endtask

  function automatic int last_symbol();
    return first_symbol + sample_count / symbol_samples - 2;
  endfunction


  // forced parameter set of the case, FORCE_LAYER_A..C
  logic [31:0] case_layers[3];

  task automatic read_case_layers();
    int fd;
    fd = $fopen("layers.txt", "r");
    if (fd == 0) $fatal(1, "cannot open layers.txt");
    if ($fscanf(fd, "%h %h %h", case_layers[0], case_layers[1], case_layers[2]) != 3)
      $fatal(1, "layers.txt unreadable");
    $fclose(fd);
  endtask

  // forces of the case, committed with the release
  task automatic force_and_release(input bit frame, input int frame_symbol, input int ts_delay);
    for (int l = 0; l < 3; l++) apb.write_ok(ADDR_FORCE_LAYER_A + 16'(4 * l), case_layers[l]);
    apb.write_ok(ADDR_FORCE_CTRL, force_word(frame, frame_symbol));
    apb.write_ok(ADDR_TS_START_DELAY, 32'(ts_delay));
    ts_delay_set = ts_delay;
    apb.write_ok(ADDR_CTRL, 32'h2);
    $display("released at symbol %0d, cycle %0d", symbol_now(), cycle);
  endtask

  task automatic run_to_symbol(input int symbol);
    logic [31:0] status;
    while (symbol_now() < symbol) begin
      repeat (20000) @(negedge clk);
      poll_status(status);
    end
  endtask

  // the frame timing is committed with the release, as the bit-true chain
  // takes it, with the index of the first window that zk_sync will place
  task automatic test_boundary();
    int fd, index;
    fd = $fopen("boundary.txt", "r");
    if (fd == 0 || $fscanf(fd, "%d", index) != 1) $fatal(1, "boundary.txt unreadable");
    $fclose(fd);
    read_case_layers();
    slot_check = 1'b1;
    sink.ready_percent = 70;
    boundary_open();
    reset_block(10);
    repeat (3) @(negedge clk);
    begin
      int refused;
      load_tables(refused);
    end
    force_and_release(1'b1, index, 16);
    player.start(spacing);
    run_to_symbol(first_symbol + sample_count / symbol_samples - 4);
    chain_summary("end of the run");
    boundary_compare();
  endtask

  // 2 ms at 390.1 MHz, and a stall long enough to fill the packet pool of
  // doc/ts.rst at 13 segments of QPSK 7/8 at 24 clocks per sample
  localparam int STALL_2MS = 780200;
  localparam int STALL_LONG = 9500000;

  task automatic case_bring_up();
    int fd, refused, frames;
    read_case_layers();
    // every frame sent, whole or not, replaces the frames the model delivers whole
    fd = $fopen("order.txt", "r");
    if (fd == 0 || $fscanf(fd, "%d %d", known_first_frame, frames) != 2)
      $fatal(1, "order.txt unreadable");
    $fclose(fd);
    known = {};
    read_ts("sent.ts", known, frames * slots);
    reset_block(10);
    repeat (3) @(negedge clk);
    load_tables(refused);
    force_and_release(1'b0, 0, 16);
    player.start(spacing);
    wait_locks(40);
    commit_frame(1'b1);
  endtask

  // decoded packets of every layer of the case in order before the event
  task automatic wait_traffic(input int packets);
    int layers;
    layers = 0;
    for (int l = 0; l < 3; l++) if (case_layers[l] != UNUSED_LAYER) layers++;
    wait_in_order(packets, 0, last_symbol(), "before the event");
    for (int l = 0; l < layers; l++)
      while (order_layer_packets[l] == 0) begin
        wait_in_order(order_loose_count + 1, 0, last_symbol(), "before the event");
      end
    $display("traffic: %0d packets in order, by layer %0d %0d %0d, symbol %0d", order_loose_count,
             order_layer_packets[0], order_layer_packets[1], order_layer_packets[2], symbol_now());
  endtask

  task automatic expect_counts(input int kind, input logic [31:0] expected, input string when);
    logic [31:0] value;
    for (int l = 0; l < LAYERS; l++) begin
      read_count(l, kind, value);
      if (value != expected)
        $fatal(1, "%s: layer %0d counter kind %0d reads %0d, expected %0d", when, l, kind, value,
               expected);
    end
  endtask

  function automatic int count_sum_delta(input logic [31:0] later[3], input logic [31:0] earlier[3]);
    int sum;
    sum = 0;
    for (int l = 0; l < LAYERS; l++) sum += int'(later[l] - earlier[l]);
    return sum;
  endfunction

  task automatic read_counts(input int kind, output logic [31:0] values[3]);
    values = '{0, 0, 0};
    for (int l = 0; l < LAYERS; l++) read_count(l, kind, values[l]);
  endtask

  task automatic test_ts_stall_2ms();
    logic [31:0] status;
    slot_check = 1'b1;
    sink.ready_percent = 60;
    order_on = 1'b1;
    case_bring_up();
    wait_traffic(20);
    apb.write_ok(ADDR_IRQ_STATUS, 32'hFFF);

    // from here every slot must carry exactly the transmitted packet
    order_strict = 1'b1;
    order_strict_count = 0;
    order_strict_first = order_last;
    order_started = '1;
    sink.stall = 1'b1;
    repeat (STALL_2MS) @(negedge clk);
    sink.stall = 1'b0;
    sink.ready_percent = 100;
    $display("sink stalled for %0d clocks, %0d packets compared so far", STALL_2MS,
             order_strict_count);
    wait_slots(4);
    check_caught_up("after a 2 ms stall");
    sink.ready_percent = 60;
    wait_in_order(0, 300, last_symbol(), "after a 2 ms stall");
    check_caught_up("end of the run");
    expect_counts(COUNT_TS_DROPPED, 0, "after a 2 ms stall");
    expect_counts(COUNT_TS_LATE, 0, "after a 2 ms stall");
    apb.read_ok(ADDR_IRQ_STATUS, status);
    if (status[IRQ_BIT_TS_DROP]) $fatal(1, "TS_DROP set by a 2 ms stall");
    $display("2 ms stall: %0d packets equal to the model in order, no drop", order_strict_count);
  endtask

  task automatic test_ts_stall_drop();
    logic [31:0] status, dropped_before[3], dropped_after[3], late_before[3], late_after[3];
    int stall_frame, dropped, late;
    slot_check = 1'b1;
    sink.ready_percent = 80;
    order_on = 1'b1;
    case_bring_up();
    apb.write_ok(ADDR_IRQ_ENABLE, 32'(1 << IRQ_BIT_TS_DROP));

    // the stall starts with the first packet of a frame
    wait_traffic(1);
    stall_frame = known_frame(order_last) + 1;
    while (known_frame(order_last) < stall_frame)
      wait_in_order(order_loose_count + 1, 0, last_symbol(), "before the stall");
    if (!first_of_frame(order_last)) $fatal(1, "frame %0d began without its first packet",
                                            stall_frame);
    read_counts(COUNT_TS_DROPPED, dropped_before);
    read_counts(COUNT_TS_LATE, late_before);
    apb.write_ok(ADDR_IRQ_STATUS, 32'hFFF);
    if (irq) $fatal(1, "o_irq high before the stall");
    order_early_frame = stall_frame;
    sink.stall = 1'b1;
    $display("sink stalled at the first packet of frame %0d, symbol %0d", stall_frame,
             symbol_now());
    repeat (STALL_LONG) @(negedge clk);
    sink.stall = 1'b0;
    sink.ready_percent = 100;

    // drops counted, status and interrupt
    read_counts(COUNT_TS_DROPPED, dropped_after);
    dropped = count_sum_delta(dropped_after, dropped_before);
    apb.read_ok(ADDR_IRQ_STATUS, status);
    $display("after a %0d-clock stall: %0d packets dropped, IRQ_STATUS 0x%03h", STALL_LONG, dropped,
             status);
    if (dropped == 0) $fatal(1, "no packet dropped by a %0d-clock stall", STALL_LONG);
    if (!status[IRQ_BIT_TS_DROP]) $fatal(1, "TS_DROP not set after packets were dropped");
    if (!irq) $fatal(1, "o_irq low with TS_DROP set and enabled");
    apb.write_ok(ADDR_IRQ_STATUS, 32'(1 << IRQ_BIT_TS_DROP));

    // back on the slot timer, then exact from the next frame on
    order_strict_armed = ORDER_WHOLE_FRAME;
    repeat (300000) @(negedge clk);
    check_caught_up("after the long stall");
    sink.ready_percent = 80;
    wait_in_order(0, 300, last_symbol(), "after the long stall");
    check_caught_up("end of the run");
    if (known_frame(order_strict_first) != stall_frame + 1)
      $fatal(1, "exact output began in frame %0d, not frame %0d after the stall",
             known_frame(order_strict_first), stall_frame + 1);

    // every packet of the stalled frame sent, dropped or discarded late
    read_counts(COUNT_TS_DROPPED, dropped_after);
    read_counts(COUNT_TS_LATE, late_after);
    dropped = count_sum_delta(dropped_after, dropped_before);
    late = count_sum_delta(late_after, late_before);
    $display("frame %0d: %0d sent (%0d early), %0d dropped, %0d discarded late, %0d transmitted",
             stall_frame, order_sent[stall_frame], order_early_count, dropped, late,
             frame_data_packets(stall_frame));
    if (order_sent[stall_frame] + dropped + late != frame_data_packets(stall_frame))
      $fatal(1, "packets of frame %0d not accounted for", stall_frame);
    apb.read_ok(ADDR_IRQ_STATUS, status);
    if (status[IRQ_BIT_TS_DROP]) $fatal(1, "TS_DROP set again after the stall ended");
  endtask

  // the layers run again and the output is exact from the first packet
  // decoded again, until every layer of the case has sent packets again
  task automatic recover_and_compare(input string what);
    wait_locks(60);
    commit_frame(1'b1);

    // packets decoded before the event may still leave from the pool, so the
    // exact comparison starts in a later frame, where the layers restart
    if (order_last >= 0) order_strict_after = known_frame(order_last);
    order_strict_armed = ORDER_PART_FRAME;
    order_layer_packets = '{0, 0, 0, 0};
    wait_in_order(0, 300, last_symbol(), what);
    for (int l = 0; l < 3; l++)
      while (case_layers[l] != UNUSED_LAYER && order_layer_packets[l] < 3)
        wait_in_order(0, order_strict_count + 1, last_symbol(), what);
    check_caught_up(what);
    $display("%s: %0d packets equal to the model in order, by layer %0d %0d %0d", what,
             order_strict_count, order_layer_packets[0], order_layer_packets[1],
             order_layer_packets[2]);
  endtask

  task automatic test_rst_three_layers();
    slot_check = 1'b1;
    sink.ready_percent = 60;
    order_on = 1'b1;
    case_bring_up();
    wait_traffic(15);
    reset_mid_traffic(1'b1);
    scoreboard_restart();
    check_readback(8);
    if (ts_tvalid) $fatal(1, "TS port busy after the reset");

    // i_rst_n clears the tables held in flops (ED_SEED, QAM64_DELAY,
    // DQPSK_MAP), so firmware loads every table again as after power-up
    begin
      int refused;
      load_tables(refused);
    end
    force_and_release(1'b0, 0, 16);
    recover_and_compare("after i_rst_n");
  endtask

  task automatic test_dp_reset_three_layers();
    slot_check = 1'b1;
    sink.ready_percent = 60;
    order_on = 1'b1;
    case_bring_up();
    wait_traffic(15);
    wait_mid_packet(20, 160);
    repeat ($urandom_range(40)) @(negedge clk);
    apb.write_ok(ADDR_CTRL, 32'h1);
    sink.idle_required = 1'b1;
    sink.idle_from = sink.cycle;
    apb.expect_read(ADDR_STATUS, 32'h0, 32'h100);
    apb.expect_read(ADDR_STATUS, 32'h0, 32'h10F);
    apb.expect_read(ADDR_TS_START_DELAY, 32'd16);
    for (int l = 0; l < 3; l++) apb.expect_read(ADDR_FORCE_LAYER_A + 16'(4 * l), case_layers[l]);
    $display("DP_RESET at cycle %0d, registers kept", cycle);
    repeat (3 * SLOT_SAMPLES * spacing) @(negedge clk);
    if (sink.byte_index != 0) $fatal(1, "packet in flight not completed under DP_RESET");
    scoreboard_restart();
    release_in_step();
    recover_and_compare("after DP_RESET");
  endtask

  // noise in place of the signal for a number of symbols
  task automatic cut_signal(input int from, input int symbols);
    for (int k = from; k < from + symbols * symbol_samples && k < player.sample_i.size(); k++) begin
      int i, q;
      // sum of twelve uniform values, about 400 RMS like the signal
      i = 0;
      q = 0;
      for (int n = 0; n < 12; n++) begin
        i += $urandom_range(400) - 200;
        q += $urandom_range(400) - 200;
      end
      player.sample_i[k] = 12'(i > 2047 ? 2047 : i < -2048 ? -2048 : i);
      player.sample_q[k] = 12'(q > 2047 ? 2047 : q < -2048 ? -2048 : q);
    end
  endtask

  task automatic test_lock_loss();
    logic [31:0] status;
    int cut_from, late_before, noise;
    slot_check = 1'b1;
    sink.ready_percent = 80;
    order_on = 1'b1;
    case_bring_up();
    apb.write_ok(ADDR_IRQ_ENABLE, 32'(1 << IRQ_BIT_LOCK_LOST));
    wait_traffic(15);
    apb.write_ok(ADDR_IRQ_STATUS, 32'hFFF);
    late_before = count_late;

    // noise from two symbols ahead, for longer than the detection bound
    lock_loss_plan(noise);
    cut_from = player.played + 2 * symbol_samples;
    cut_signal(cut_from, noise);
    $display("signal cut from symbol %0d for %0d symbols", first_symbol + cut_from / symbol_samples,
             noise);
    lock_loss_watch(cut_from);
    do begin
      repeat (2000) @(negedge clk);
      apb.read_ok(ADDR_STATUS, status);
      if (player.played > cut_from + noise * symbol_samples)
        $fatal(1, "GI lock kept through %0d symbols of noise (STATUS 0x%03h)", noise, status);
    end while (status[STATUS_GI_LOCK]);
    $display("GI lock lost at symbol %0d", symbol_now());
    repeat (4 * symbol_samples * spacing) @(negedge clk);
    // a loss restarts every later stage (doc/acquisition.rst); listed and
    // failed at the end, so the recovery is still checked
    apb.read_ok(ADDR_STATUS, status);
    if (status[2:0] != 3'b000 && player.played < cut_from + noise * symbol_samples) begin
      $display("later stages still locked four symbols after the loss (STATUS 0x%03h)", status);
      deferred++;
    end
    apb.read_ok(ADDR_IRQ_STATUS, status);
    if (!status[IRQ_BIT_LOCK_LOST]) $fatal(1, "LOCK_LOST not set (IRQ_STATUS 0x%03h)", status);
    if (!irq) $fatal(1, "o_irq low with LOCK_LOST set and enabled");
    apb.write_ok(ADDR_IRQ_STATUS, 32'(1 << IRQ_BIT_LOCK_LOST));

    // firmware commits the frame timing again once the signal is back
    while (player.played < cut_from + noise * symbol_samples) @(negedge clk);
    recover_and_compare("after the loss of lock");
    if (count_late == late_before) $fatal(1, "no late null while the layers restarted");
  endtask

  // 13 segments of 64QAM 7/8 at GI 1/32 need more Viterbi steps per symbol
  // than 24 clocks per sample give, so backpressure reaches the FFT readout
  task automatic test_overrun();
    logic [31:0] status;
    int limit;
    slot_check = 1'b1;
    sink.ready_percent = 100;
    order_on = 1'b1;
    case_bring_up();
    apb.write_ok(ADDR_IRQ_ENABLE, 32'(1 << IRQ_BIT_SYMBOL_OVERRUN));
    limit = symbol_now() + 120;
    do begin
      repeat (20000) @(negedge clk);
      poll_status(status);
      apb.read_ok(ADDR_IRQ_STATUS, status);
      if (symbol_now() > limit)
        $fatal(1, "no symbol overrun by symbol %0d at %0d clocks per sample", symbol_now(),
               spacing);
    end while (!status[IRQ_BIT_SYMBOL_OVERRUN]);
    if (!irq) $fatal(1, "o_irq low with SYMBOL_OVERRUN set and enabled");
    $display("symbol overrun at symbol %0d", symbol_now());

    // at the nominal spacing the chain keeps up and the layers run again
    change_spacing(48);
    repeat (2 * symbol_samples * 48) @(negedge clk);
    apb.write_ok(ADDR_IRQ_STATUS, 32'hFFF);
    recover_and_compare("after the symbol overrun");
    apb.read_ok(ADDR_IRQ_STATUS, status);
    if (status[IRQ_BIT_SYMBOL_OVERRUN]) $fatal(1, "symbol overrun at the nominal spacing");
  endtask

  task automatic topa_test(input string name);
    case (name)
      "boundary_qpsk12", "boundary_qpsk23_offsets", "boundary_mode2": test_boundary();
      "ts_stall_2ms": test_ts_stall_2ms();
      "ts_stall_drop": test_ts_stall_drop();
      "rst_three_layers": test_rst_three_layers();
      "dp_reset_three_layers": test_dp_reset_three_layers();
      "lock_loss": test_lock_loss();
      "overrun": test_overrun();
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask

  // with +chain_trace, one line per symbol leaving zk_pilot: what each stage
  // from zk_tdi to zk_ts passed on since the line before
  bit chain_trace = 1'b0;
  int trace_cells = 0, trace_steps = 0, trace_bytes = 0, trace_packets = 0, trace_errors = 0;
  int trace_restarts = 0, trace_overruns = 0;
  string trace_starts = "";

  initial chain_trace = $test$plusargs("chain_trace");

  always @(posedge clk) begin
    if (chain_trace && rst_n) begin
      if (dut.tdi_valid && dut.tdi_ready && dut.tdi_tag.valid) trace_cells++;
      if (dut.tdi_valid && dut.tdi_ready && dut.tdi_tag.frame_start)
        trace_starts = {trace_starts, $sformatf(" tdi %0d/%0d", dut.tdi_tag.layer,
                                                dut.tdi_tag.valid)};
      if (dut.llr_valid && dut.llr_ready && dut.llr_tag.valid) trace_steps++;
      if (dut.llr_valid && dut.llr_ready && dut.llr_tag.frame_start)
        trace_starts = {trace_starts, $sformatf(" demap %0d/%0d", dut.llr_tag.layer,
                                                dut.llr_tag.valid)};
      if (dut.byte_valid && dut.byte_ready) trace_bytes++;
      if (dut.byte_valid && dut.byte_ready && dut.byte_tag.frame_start)
        trace_starts = {trace_starts, $sformatf(" vit %0d", dut.byte_tag.layer)};
      if (dut.pkt_valid && dut.pkt_ready && dut.pkt_tag.packet_end) begin
        trace_packets++;
        if (dut.pkt_tag.error) trace_errors++;
      end
      if (dut.pkt_valid && dut.pkt_ready && dut.pkt_tag.packet_start && dut.pkt_tag.frame_start)
        trace_starts = {trace_starts, $sformatf(" rs %0d frame %0d skip %0d", dut.pkt_tag.layer,
                                                dut.pkt_tag.frame, dut.pkt_tag.skip)};
      if (dut.layer_restart != '0) trace_restarts++;
      if (dut.overrun) trace_overruns++;
      if (dut.pilot_valid && dut.pilot_ready && dut.pilot_tag.symbol_start) begin
        $display("trace: symbol %0d frame %0d (input %0d): cells %0d steps %0d bytes %0d packets %0d (%0d errored) rs lock %b restarts %0d overruns %0d%s",
                 dut.pilot_tag.symbol, dut.pilot_tag.frame, symbol_now(), trace_cells,
                 trace_steps, trace_bytes, trace_packets, trace_errors, dut.rs_locked,
                 trace_restarts, trace_overruns, trace_starts);
        trace_cells = 0;
        trace_steps = 0;
        trace_bytes = 0;
        trace_packets = 0;
        trace_errors = 0;
        trace_restarts = 0;
        trace_overruns = 0;
        trace_starts = "";
      end
    end
  end
