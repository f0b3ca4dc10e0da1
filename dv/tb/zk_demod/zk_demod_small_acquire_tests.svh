  // small-build acquisition with nothing forced, written by
  // dv/tb/zk_demod_small/gen_acquire.py

  logic [31:0] small_acq_words      [3];
  logic [31:0] small_acq_raw        [2] [7];
  int          small_acq_first_frame;
  int          small_acq_frames;
  int          small_acq_first_slot;
  int          small_acq_delay;
  int          small_acq_raw_frames = 0;
  int          small_acq_raw_wrong = 0;
  logic        small_acq_irq_before = 1'b0;
  longint      small_acq_irq_rise = 0;
  longint      small_acq_handled = 0;

  always @(posedge clk) begin
    small_acq_irq_before <= irq;
    if (irq && !small_acq_irq_before) small_acq_irq_rise <= cycle;
  end

  task automatic small_acq_read();
    int fd, n;
    fd = $fopen("acquire_small.txt", "r");
    if (fd == 0) $fatal(1, "cannot open acquire_small.txt");
    n = $fscanf(fd, "%h %h %h %d %d %d %d", small_acq_words[0], small_acq_words[1],
                small_acq_words[2], small_acq_first_frame, small_acq_frames,
                small_acq_first_slot, small_acq_delay);
    if (n != 7) $fatal(1, "acquire_small.txt: %0d fields", n);
    known_first_frame = small_acq_first_frame;
    for (int p = 0; p < 2; p++)
      for (int w = 0; w < 7; w++)
        if ($fscanf(fd, "%h", small_acq_raw[p][w]) != 1)
          $fatal(1, "acquire_small.txt: raw frame %0d word %0d unreadable", p, w);
    $fclose(fd);
  endtask

  // events of a frame boundary come in the first symbols of the next frame
  function automatic int small_acq_closed_frame();
    return (symbol_now() + FRAME_SYMBOLS / 2) / FRAME_SYMBOLS - 1;
  endfunction

  function automatic string small_acq_when(input longint at);
    return $sformatf("clock %0d, symbol %0d (index %0d)", at, symbol_now(),
                     symbol_now() % FRAME_SYMBOLS);
  endfunction

  task automatic small_acq_expect_set(input logic [15:0] base, input string what,
                                      input longint at);
    logic [31:0] data;
    string name[3];
    name = '{"A", "B", "C"};
    for (int l = 0; l < 3; l++) begin
      apb.read_ok(base + 16'(4 * l), data);
      if (data[15:0] != small_acq_words[l][15:0])
        $fatal(1, "%s_%s reads 0x%04h at the %s, the model sent 0x%04h", what, name[l],
               data[15:0], small_acq_when(at), small_acq_words[l][15:0]);
    end
  endtask

  task automatic small_acq_show_sets();
    logic [31:0] data;
    $write("  TMCC_CURRENT_A..C");
    for (int l = 0; l < 3; l++) begin
      apb.read_ok(ADDR_TMCC_CURRENT_A + 16'(4 * l), data);
      $write(" 0x%04h", data[15:0]);
    end
    $write(", TMCC_NEXT_A..C");
    for (int l = 0; l < 3; l++) begin
      apb.read_ok(ADDR_TMCC_NEXT_A + 16'(4 * l), data);
      $write(" 0x%04h", data[15:0]);
    end
    apb.read_ok(ADDR_TMCC_INFO, data);
    $display(", TMCC_INFO 0x%04h, sent 0x%04h 0x%04h 0x%04h", data[15:0],
             small_acq_words[0][15:0], small_acq_words[1][15:0], small_acq_words[2][15:0]);
  endtask

  // every captured frame against the sent one; wrong bits are listed and
  // failed at the end, so the parameter checks still report first
  task automatic small_acq_check_raw(input longint at);
    logic [31:0] data;
    int frame, wrong;
    string bits;
    frame = small_acq_closed_frame();
    wrong = 0;
    bits  = "";
    for (int w = 0; w < 7; w++) begin
      apb.read_ok(ADDR_TMCC_RAW_0 + 16'(4 * w), data);
      for (int b = 0; b < 32; b++)
        if (32 * w + b < 204 && data[b] != small_acq_raw[frame%2][w][b]) begin
          wrong++;
          bits = {bits, $sformatf(" B%0d", 32 * w + b)};
        end
    end
    apb.write_ok(ADDR_TMCC_RAW_STATUS, 32'h3);
    small_acq_raw_frames++;
    if (wrong == 0) begin
      $display("TMCC_RAW of frame %0d equal to the sent frame (%s)", frame, small_acq_when(at));
      return;
    end
    $display("TMCC_RAW of frame %0d (%s): %0d bits differ from the sent frame:%s", frame,
             small_acq_when(at), wrong, bits);
    small_acq_raw_wrong += wrong;
    deferred++;
  endtask

  // the TS of the frame the set was acquired at, from layer A's packet 11
  // (doc/rs.rst, Frames), and of the frame after it
  task automatic small_acq_start_compare(input int frame);
    int base;
    if (frame < small_acq_first_frame || frame + 1 > small_acq_first_frame + small_acq_frames - 1)
      $fatal(1, "the model lists frames %0d to %0d, frames %0d and %0d are compared",
             small_acq_first_frame, small_acq_first_frame + small_acq_frames - 1, frame,
             frame + 1);
    if (count_data != 0 || count_error != 0)
      $fatal(1, "%0d data packets left before the parameter switch", count_data + count_error);
    base = (frame - small_acq_first_frame) * slots;
    for (int k = 0; k < 2 * slots; k++) begin
      hier_expected.push_back(known[base+k]);
      hier_care.push_back(1);
    end
    hier_limit = 2 * slots;
    hier_must_from = small_acq_first_slot;
    hier_step_at = -1;
    hier_check = 1'b1;
    $display("multiplex frames %0d and %0d compared from layer A's packet 11 (slot %0d)", frame,
             frame + 1, small_acq_first_slot);
  endtask

  task automatic test_small_acquire();
    logic [31:0] status, events, data;
    logic [3:0] seen;
    int refused, release_symbol, lock_frame, switches, limit, next_summary;
    bit aligned_seen;
    longint at;
    small_acq_read();
    slot_check = 1'b1;
    sink.ready_percent = 80;
    reset_block(10);
    repeat (3) @(negedge clk);
    load_tables(refused);
    check_readback(1);
    apb.write_ok(ADDR_TS_START_DELAY, 32'(small_acq_delay));
    ts_delay_set = small_acq_delay;
    // AC_CAPTURE comes every symbol and is left out of the interrupt
    apb.write_ok(ADDR_IRQ_ENABLE, 32'hFFF & ~32'(1 << IRQ_AC_CAPTURE));
    apb.write_ok(ADDR_FORCE_CTRL, 32'h0);
    apb.write_ok(ADDR_CTRL, 32'h0);
    player.start(spacing);
    release_symbol = symbol_now();
    $display("released with nothing forced at symbol %0d, cycle %0d", release_symbol, cycle);

    seen = '0;
    lock_frame = -1;
    switches = 0;
    aligned_seen = 1'b0;
    limit = first_symbol + int'((budget - 200000) / (longint'(symbol_samples) * spacing));
    if (limit > first_symbol + sample_count / symbol_samples - 1)
      limit = first_symbol + sample_count / symbol_samples - 1;
    next_summary = symbol_now() + 64;
    while (!hier_done) begin
      repeat (2000) @(negedge clk);
      poll_status(status);

      // locks rise in order and never fall
      for (int b = 0; b < 4; b++) begin
        if (status[b] && !seen[b]) begin
          seen[b] = 1'b1;
          $display("STATUS bit %0d set at symbol %0d, %0d after the release", b, symbol_now(),
                   symbol_now() - release_symbol);
        end
        if (seen[b] && !status[b])
          $fatal(1, "STATUS bit %0d fell at symbol %0d (STATUS 0x%03h)", b, symbol_now(), status);
      end
      if (status[STATUS_GI_LOCK] &&
          (status[5:4] != 2'(case_mode - 1) || status[7:6] != 2'(case_gi)))
        $fatal(1, "STATUS 0x%03h shows mode %0d GI code %0d, the signal is mode %0d GI code %0d",
               status, status[5:4] + 1, status[7:6], case_mode, case_gi);

      if (irq) begin
        at = small_acq_irq_rise > small_acq_handled ? small_acq_irq_rise : cycle;
        apb.read_ok(ADDR_IRQ_STATUS, events);
        events &= 32'hFFF & ~32'(1 << IRQ_AC_CAPTURE);
        apb.write_ok(ADDR_IRQ_STATUS, events);
        small_acq_handled = cycle;

        if (events[IRQ_FRAME_LOCK]) begin
          if (lock_frame >= 0) $fatal(1, "second FRAME_LOCK at the %s", small_acq_when(at));
          // the lock comes with the second sync word, at index 16
          if (symbol_now() % FRAME_SYMBOLS < 16 || symbol_now() % FRAME_SYMBOLS > 19)
            $fatal(1, "FRAME_LOCK at the %s, not at index 16", small_acq_when(at));
          lock_frame = symbol_now() / FRAME_SYMBOLS;
          $display("FRAME_LOCK in frame %0d at the %s", lock_frame, small_acq_when(at));
        end
        if (events[IRQ_TMCC_FRAME]) small_acq_check_raw(at);
        if (events[IRQ_PARAM_SWITCH]) begin
          switches++;
          if (switches > 1) begin
            small_acq_show_sets();
            $fatal(1, "second PARAM_SWITCH at the %s (IRQ_STATUS 0x%03h)", small_acq_when(at),
                   events);
          end
          if (lock_frame < 0) $fatal(1, "PARAM_SWITCH before FRAME_LOCK");
          hier_expect_boundary("PARAM_SWITCH of the acquired set");
          // the first match and the lock frame give the two readings
          if (small_acq_closed_frame() != lock_frame)
            $fatal(1, "PARAM_SWITCH at the end of frame %0d, the lock frame is %0d",
                   small_acq_closed_frame(), lock_frame);
          small_acq_expect_set(ADDR_TMCC_CURRENT_A, "TMCC_CURRENT", at);
          small_acq_expect_set(ADDR_TMCC_NEXT_A, "TMCC_NEXT", at);
          apb.read_ok(ADDR_TMCC_INFO, data);
          if (data[15:0] != 16'h106F)
            $fatal(1, "TMCC_INFO reads 0x%04h at the %s, 0x106f expected", data[15:0],
                   small_acq_when(at));
          $display("PARAM_SWITCH at the end of the lock frame %0d, the sent set acquired (%s)",
                   lock_frame, small_acq_when(at));
          small_acq_start_compare(lock_frame);
        end
        if (events[IRQ_CFG_TMCC_CODE] || events[IRQ_PARAM_MISMATCH] || events[IRQ_LOCK_LOST] ||
            events[IRQ_SYMBOL_OVERRUN] || events[IRQ_TS_DROP] || events[IRQ_CFG_TDI_REGION]) begin
          small_acq_show_sets();
          $fatal(1, "IRQ_STATUS 0x%03h at the %s", events, small_acq_when(at));
        end
        if (events[IRQ_CFG_SLOT_BANK] || events[IRQ_SLOT_SWITCH])
          $display("IRQ_STATUS 0x%03h at the %s", events, small_acq_when(at));
      end

      if (lock_frame < 0 && symbol_now() > release_symbol + 2 * FRAME_SYMBOLS + 80)
        $fatal(1, "no FRAME_LOCK by symbol %0d (STATUS 0x%03h)", symbol_now(), status);
      if (lock_frame >= 0 && switches == 0 && symbol_now() > (lock_frame + 1) * FRAME_SYMBOLS + 8)
      begin
        small_acq_show_sets();
        $fatal(1, "no PARAM_SWITCH at the end of the lock frame %0d (symbol %0d)", lock_frame,
               symbol_now());
      end
      if (hier_next >= 0 && !aligned_seen) begin
        aligned_seen = 1'b1;
        if (hier_aligned_at != small_acq_first_slot)
          $fatal(1, "the first data packet is packet %0d of frame %0d, layer A's packet 11 is in slot %0d",
                 hier_aligned_at % slots, lock_frame + hier_aligned_at / slots,
                 small_acq_first_slot);
      end
      if (symbol_now() >= next_summary) begin
        chain_summary("progress");
        next_summary += 64;
      end
      if (symbol_now() >= limit) begin
        chain_summary("at the last symbol of the run");
        $fatal(1, "the compared packets did not come out (next %0d of %0d)", hier_next,
               hier_limit);
      end
    end

    chain_summary("compared packets out");
    check_caught_up("end of the compared packets");
    if (seen != 4'hF) $fatal(1, "locks seen 0x%01h", seen);
    small_acq_expect_set(ADDR_TMCC_CURRENT_A, "TMCC_CURRENT", cycle);
    small_acq_expect_set(ADDR_TMCC_NEXT_A, "TMCC_NEXT", cycle);
    apb.read_ok(ADDR_TMCC_INFO, data);
    if (data[15:0] != 16'h106F) $fatal(1, "TMCC_INFO reads 0x%04h at the end", data[15:0]);
    for (int c = 0; c < 4; c++) begin
      apb.read_ok(ADDR_COUNT_BASE + 16'(4 * c), data);
      if (c != COUNT_RS_CORRECTED && data != 0)
        $fatal(1, "layer A counter %0d reads %0d at the end", c, data);
    end
    if (count_error != 0) $fatal(1, "%0d packets with the error flag", count_error);
    $display("acquired at the end of frame %0d, packets %0d to %0d of frames %0d and %0d equal to the model, %0d raw frames checked, %0d wrong bits",
             lock_frame, hier_aligned_at, hier_limit - 1, lock_frame, lock_frame + 1,
             small_acq_raw_frames, small_acq_raw_wrong);
  endtask

  initial begin
    wait (group == GROUP_SMALL_ACQUIRE);
    test_small_acquire();
    group_done = 1'b1;
  end
