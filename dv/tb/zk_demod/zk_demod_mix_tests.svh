  // acquisition of mixed segment layouts with nothing forced

  localparam int MIX_RAW_WORDS = 7;
  localparam int MIX_RAW_VALID = 0;
  localparam int MIX_RAW_MISSED = 1;

  // from mix.txt: the lock frame, the sent TMCC frame of even and odd frames
  // and the bits compared
  int          mix_lock_frame;
  logic [31:0] mix_raw_even [MIX_RAW_WORDS];
  logic [31:0] mix_raw_odd  [MIX_RAW_WORDS];
  logic [31:0] mix_raw_mask [MIX_RAW_WORDS];

  task automatic mix_read();
    int fd, n;
    fd = $fopen("mix.txt", "r");
    if (fd == 0) $fatal(1, "cannot open mix.txt");
    n = $fscanf(fd, "%d", mix_lock_frame);
    for (int w = 0; w < MIX_RAW_WORDS; w++) n += $fscanf(fd, " %h", mix_raw_even[w]);
    for (int w = 0; w < MIX_RAW_WORDS; w++) n += $fscanf(fd, " %h", mix_raw_odd[w]);
    for (int w = 0; w < MIX_RAW_WORDS; w++) n += $fscanf(fd, " %h", mix_raw_mask[w]);
    if (n != 1 + 3 * MIX_RAW_WORDS) $fatal(1, "mix.txt: %0d fields", n);
    $fclose(fd);
  endtask

  // the captured frame against the bits sent in that frame; a wrong bit is
  // listed and failed at the end, so that the run goes on to the TS
  task automatic mix_raw_check(input int frame);
    logic [31:0] data, want;
    int wrong;
    wrong = 0;
    for (int w = 0; w < MIX_RAW_WORDS; w++) begin
      apb.read_ok(ADDR_TMCC_RAW_0 + 16'(4 * w), data);
      want = frame % 2 == 0 ? mix_raw_even[w] : mix_raw_odd[w];
      for (int b = 0; b < 32; b++)
      if (mix_raw_mask[w][b] && data[b] != want[b]) begin
        if (wrong < 16)
          $display("TMCC_RAW of frame %0d: B%0d reads %0d, sent %0d (TMCC_RAW_%0d 0x%08h, cycle %0d)",
                   frame, 32 * w + b, data[b], want[b], w, data, cycle);
        wrong++;
      end
    end
    if (wrong != 0) begin
      $display("TMCC_RAW of frame %0d: %0d bits differ from the sent frame", frame, wrong);
      deferred++;
    end else begin
      $display("TMCC_RAW of frame %0d equal to the sent frame at symbol %0d", frame, symbol_now());
    end
  endtask

  // GI and offset lock, SP lock and frame lock, each held from its rise, then
  // the sent set at the end of the lock frame and both layers against the model
  task automatic test_hier_mix();
    logic [31:0] status, irq_status, raw_status, data;
    logic [15:0] hysteresis;
    logic [3:0] seen;
    int release_symbol, raw_frame, compared_layer[2];
    bit locked, switched, raw_taken;
    mix_read();
    slot_check = 1'b1;
    sink.ready_percent = 80;
    hier_release(1'b0);
    release_symbol = symbol_now();
    if ($value$plusargs("lock_hysteresis=%h", hysteresis)) begin
      apb.write_ok(ADDR_LOCK_HYSTERESIS, 32'(hysteresis));
      $display("LOCK_HYSTERESIS 0x%04h", hysteresis);
    end

    seen = '0;
    locked = 1'b0;
    switched = 1'b0;
    raw_taken = 1'b0;
    while (!switched || !raw_taken) begin
      repeat (1000) @(negedge clk);
      poll_status(status);
      hier_irq(irq_status);
      for (int b = 0; b < 4; b++) begin
        if (status[b] && !seen[b]) begin
          seen[b] = 1'b1;
          $display("STATUS bit %0d set at symbol %0d, cycle %0d", b, symbol_now(), cycle);
        end
        if (seen[b] && !status[b])
          $fatal(1, "STATUS bit %0d fell at symbol %0d, cycle %0d (STATUS 0x%03h)", b,
                 symbol_now(), cycle, status);
      end
      if (!(seen[STATUS_GI_LOCK] && seen[STATUS_OFFSET_LOCK]) &&
          symbol_now() > release_symbol + lock_symbols)
        $fatal(1, "no GI and offset lock within %0d symbols of the release (STATUS 0x%03h)",
               lock_symbols, status);
      if (status[STATUS_SP_LOCK] && !status[STATUS_OFFSET_LOCK])
        $fatal(1, "SP lock without offset lock");
      if (status[STATUS_FRAME_LOCK] && !status[STATUS_OFFSET_LOCK])
        $fatal(1, "frame lock without offset lock");
      if (status[STATUS_GI_LOCK] &&
          (status[5:4] != 2'(case_mode - 1) || status[7:6] != 2'(case_gi)))
        $fatal(1, "STATUS shows mode %0d GI %0d, the case is mode %0d GI %0d", status[5:4] + 1,
               status[7:6], case_mode, case_gi);

      // the lock comes with the second sync word, index 16 of the lock frame
      if (irq_status[IRQ_FRAME_LOCK]) begin
        if (!status[STATUS_FRAME_LOCK]) $fatal(1, "FRAME_LOCK interrupt without STATUS.FRAME_LOCK");
        if (symbol_now() / FRAME_SYMBOLS != mix_lock_frame ||
            symbol_now() % FRAME_SYMBOLS < 16 || symbol_now() % FRAME_SYMBOLS > 19)
          $fatal(1, "FRAME_LOCK at symbol %0d, index %0d of frame %0d, expected index 16 of frame %0d",
                 symbol_now(), symbol_now() % FRAME_SYMBOLS, symbol_now() / FRAME_SYMBOLS,
                 mix_lock_frame);
        locked = 1'b1;
        $display("FRAME_LOCK interrupt at symbol %0d", symbol_now());
      end

      // the set read in the frame of the first sync word and in the lock frame
      if (irq_status[IRQ_PARAM_SWITCH]) begin
        if (!locked || switched)
          $fatal(1, "PARAM_SWITCH at symbol %0d, %s", symbol_now(),
                 switched ? "a second switch" : "before FRAME_LOCK");
        hier_expect_boundary("PARAM_SWITCH of the acquired set");
        if ((symbol_now() + 2) / FRAME_SYMBOLS != mix_lock_frame + 1)
          $fatal(1, "PARAM_SWITCH at symbol %0d, not at the end of lock frame %0d", symbol_now(),
                 mix_lock_frame);
        hier_expect_layers(ADDR_TMCC_CURRENT_A, hier_words, "TMCC_CURRENT");
        apb.read_ok(ADDR_TMCC_INFO, data);
        if (data[3:0] != 4'hF || data[5] != hier_partial || data[15:12] != 4'd1)
          $fatal(1, "TMCC_INFO 0x%04h after the acquisition", data);
        switched = 1'b1;
        $display("PARAM_SWITCH at symbol %0d, TMCC_CURRENT and TMCC_INFO 0x%04h as sent",
                 symbol_now(), data);
      end

      // every captured frame, the lock frame's detected with the layouts unknown
      apb.read_ok(ADDR_TMCC_RAW_STATUS, raw_status);
      if (raw_status[MIX_RAW_VALID]) begin
        raw_frame = (symbol_now() - 8) / FRAME_SYMBOLS;
        if (raw_status[MIX_RAW_MISSED])
          $fatal(1, "TMCC_RAW_STATUS 0x%02h at symbol %0d, a frame missed", raw_status,
                 symbol_now());
        mix_raw_check(raw_frame);
        apb.write_ok(ADDR_TMCC_RAW_STATUS, 32'h3);
        if (raw_frame == mix_lock_frame) raw_taken = 1'b1;
      end

      if (symbol_now() > (mix_lock_frame + 1) * FRAME_SYMBOLS + 8)
        $fatal(1, "no parameters and lock frame by symbol %0d (STATUS 0x%03h)", symbol_now(),
               status);
    end
    // stage 4 does not wait for the SP phase, so SP lock may still come
    if ((seen | 4'(1 << STATUS_SP_LOCK)) != 4'hF)
      $fatal(1, "locks seen 0x%01h at the switch", seen);
    if (!seen[STATUS_SP_LOCK]) $display("no SP lock yet at the switch");

    // both layers from their packet 11 of the first decoded frame
    hier_stream(0);
    compared_layer = '{0, 0};
    for (int k = hier_aligned_at; k < hier_limit; k++)
      if (hier_care[k] == 1 && hier_expected[k].user[1:0] < 2'd2)
        compared_layer[hier_expected[k].user[1:0]]++;
    $display("packets compared: %0d of layer A, %0d of layer B", compared_layer[0],
             compared_layer[1]);
    if (compared_layer[0] == 0 || compared_layer[1] == 0)
      $fatal(1, "a layer has no compared packet");

    // registers at the end, and the frame after the lock frame, which the
    // capture kept once the lock frame was cleared
    apb.read_ok(ADDR_STATUS, data);
    if (data != (32'h10F | 32'(case_gi) << 6 | 32'(case_mode - 1) << 4))
      $fatal(1, "STATUS 0x%03h at the end, every lock expected", data);
    apb.read_ok(ADDR_TMCC_INFO, data);
    if (data[3:0] != 4'hF || data[5] != hier_partial || data[15:12] != 4'd1)
      $fatal(1, "TMCC_INFO 0x%04h at the end, epoch 1 and countdown 15 expected", data);
    hier_expect_layers(ADDR_TMCC_CURRENT_A, hier_words, "TMCC_CURRENT");
    hier_expect_layers(ADDR_TMCC_NEXT_A, hier_words, "TMCC_NEXT");
    hier_irq(irq_status);
    if (irq_status[IRQ_PARAM_SWITCH] || irq_status[IRQ_FRAME_LOCK])
      $fatal(1, "IRQ_STATUS 0x%03h at the end", irq_status);
    apb.read_ok(ADDR_TMCC_RAW_STATUS, raw_status);
    if (!raw_status[MIX_RAW_VALID])
      $fatal(1, "TMCC_RAW_STATUS 0x%02h at the end, no frame captured after the lock frame",
             raw_status);
    mix_raw_check(mix_lock_frame + 1);
  endtask
