  // settings of the hierarchical tests, from hier.txt
  bit          hier_partial = 1'b0;
  bit          hier_tmcc_params = 1'b0;
  logic [31:0] hier_words          [3];
  logic [31:0] hier_new_words      [3];
  int          hier_switch_frame;
  int          hier_must_from;
  int          hier_limit;
  logic [15:0] hier_sleep;
  int          hier_delay;
  int          hier_step_at;

  // expected TS: every packet from the first expected frame on, and whether
  // it is compared (0 for a layer refilling after a switch, 2 for a slot that
  // must carry a null of the slot map)
  expected_t   hier_expected       [$];
  int          hier_care           [$];
  bit          hier_check = 1'b0;
  bit          hier_done = 1'b0;
  int          hier_next = -1;
  int          hier_aligned_at = -1;
  int          hier_out_offset = 0;
  int          hier_free = 0;
  int          hier_nulled = 0;
  int          hier_skipped = 0;
  // packets of B and C that differ, listed and failed at the end, so that
  // the slot grid of a later frame is still checked
  bit          hier_defer_bc = 1'b0;
  int          hier_wrong_bc = 0;
  // frame timing forced for the whole run, so the TMCC search never locks
  bit          hier_frame_forced = 1'b0;
  // layer A kept free of errors over the whole run: no packet with the error
  // flag and RS_UNCORRECTABLE 0; its wrong packets are listed with their
  // clock and failed at the end, so that the whole burst is reported
  bit          hier_a_clean = 1'b0;
  int          hier_wrong_a = 0;
  // only a differential center segment received, so SP lock is not required
  // and LOCK_LOST is judged by leave_dqpsk_poll
  bit          hier_sp_optional = 1'b0;
  // index in the frame before the switch from which a change of receive
  // choice is committed
  int          hier_commit_index = 100;

  function automatic bit hier_layer_used(input int l);
    return hier_words[l][15:0] != UNUSED_LAYER[15:0];
  endfunction

  int          hier_a_reported = -1;
  logic [31:0] hier_a_corrected = 0;

  // during the run a new count is printed, at the end any count fails;
  // corrected packets are only printed, as a sign of a phase or level step
  task automatic hier_check_a(input string when, input bit last = 1'b0);
    logic [31:0] uncorrectable, corrected;
    string counts;
    apb.read_ok(ADDR_COUNT_BASE + 16'(4 * COUNT_RS_CORRECTED), corrected);
    if (corrected != hier_a_corrected) begin
      $display("%s, cycle %0d: RS_CORRECTED of layer A reads %0d", when, cycle, corrected);
      hier_a_corrected = corrected;
    end
    apb.read_ok(ADDR_COUNT_BASE + 16'(4 * COUNT_RS_UNCORRECTABLE), uncorrectable);
    counts = $sformatf("RS_UNCORRECTABLE of layer A reads %0d, %0d packets of A with the error flag, %0d wrong packets of A",
                       uncorrectable, count_error_a, hier_wrong_a);
    if (uncorrectable != 0 || count_error_a != 0) begin
      if (last) $fatal(1, "%s: %s", when, counts);
      if (int'(uncorrectable) + count_error_a != hier_a_reported) begin
        hier_a_reported = int'(uncorrectable) + count_error_a;
        $display("%s, cycle %0d: %s", when, cycle, counts);
      end
    end
  endtask

  // window slips of zk_sync
  int          hier_slips_insert = 0;
  int          hier_slips_skip = 0;
  always @(posedge clk) begin
    if (dut.sync_slip_insert) hier_slips_insert++;
    if (dut.sync_slip_skip) hier_slips_skip++;
  end

  // clocks from a window start to the frame-start carrier leaving zk_pilot,
  // and the window moves, printed for the grid step of a change of receive
  // choice
  longint      hier_window_cycle = -1;
  // sum of the window moves, and that sum at each frame-start carrier
  int          hier_moves = 0;
  int          hier_moves_at_frame[$];
  always @(posedge clk)
    if (pacing_watch && rst_n && dut.dp_rst_n) begin
      if (dut.td_valid && dut.td_tag.symbol_start) hier_window_cycle = cycle;
      if (dut.td_valid && dut.td_tag.symbol_start)
        hier_moves += int'($signed(dut.td_tag.window_move));
      if (dut.pilot_valid && dut.pilot_ready && dut.pilot_tag.frame_start &&
          dut.pilot_tag.symbol_start)
        hier_moves_at_frame.push_back(hier_moves);
      // widened to int first, because the simulator prints a positive 13-bit signed value
      // with stray upper bits
      if (dut.td_valid && dut.td_tag.symbol_start && dut.td_tag.window_move != 0)
        $display("window move of %0d samples at symbol %0d, pruning %b",
                 int'($signed(dut.td_tag.window_move)), symbol_now(), dut.prune);
      if (dut.pilot_valid && dut.pilot_ready && dut.pilot_tag.frame_start &&
          dut.pilot_tag.symbol_start)
        $display("frame-start carrier out of zk_pilot %0d clocks after the latest window start, symbol %0d, pruning %b, window slips %0d inserted and %0d skipped",
                 cycle - hier_window_cycle, symbol_now(), dut.prune, hier_slips_insert,
                 hier_slips_skip);
    end

  // cells of impulse symbols out of zk_chest
  int          hier_impulse_symbol = -1;
  int          hier_impulse_cells = 0;
  int          hier_impulse_flagged[$];

  initial void'($value$plusargs("impulse_symbol=%d", hier_impulse_symbol));

  always @(posedge clk)
    if (hier_check && rst_n && dut.dp_rst_n && dut.cell_valid && dut.cell_ready &&
        dut.cell_tag.impulse) begin
      if (dut.cell_data.csi != 0)
        $fatal(1, "zk_chest: a cell of impulse symbol index %0d has CSI %0d", dut.cell_tag.symbol,
               dut.cell_data.csi);
      hier_impulse_cells++;
      if (hier_impulse_flagged.size() == 0 ||
          hier_impulse_flagged[$] != int'(dut.cell_tag.symbol))
        hier_impulse_flagged.push_back(int'(dut.cell_tag.symbol));
    end

  // a window that ends inside the burst flags the symbol after it as well
  task automatic hier_impulse_check();
    int first;
    bit seen[2];
    first = hier_impulse_symbol % FRAME_SYMBOLS;
    $display("zk_chest: %0d cells with the impulse flag, symbol indices %p", hier_impulse_cells,
             hier_impulse_flagged);
    seen = '{1'b0, 1'b0};
    foreach (hier_impulse_flagged[k]) begin
      int offset;
      offset = (hier_impulse_flagged[k] - first + FRAME_SYMBOLS) % FRAME_SYMBOLS;
      if (offset < 2) seen[offset] = 1'b1;
      else if (offset != 2)
        $fatal(1, "symbol index %0d flagged as an impulse, the burst is on %0d and %0d",
               hier_impulse_flagged[k], first, (first + 1) % FRAME_SYMBOLS);
    end
    if (!seen[0] || !seen[1])
      $fatal(1, "impulse symbols %0d and %0d (indices %0d and %0d) not both flagged",
             hier_impulse_symbol, hier_impulse_symbol + 1, first, (first + 1) % FRAME_SYMBOLS);
  endtask

  task automatic hier_read();
    int fd, n, value;
    logic [31:0] words[7];
    fd = $fopen("hier.txt", "r");
    if (fd == 0) $fatal(1, "cannot open hier.txt");
    n = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d %d %d", words[0], words[1], words[2],
                words[3], words[4], words[5], words[6], hier_switch_frame, hier_must_from,
                hier_limit, hier_sleep, hier_delay, hier_step_at);
    if (n != 13) $fatal(1, "hier.txt: %0d fields", n);
    $fclose(fd);
    hier_partial = words[0][0];
    for (int l = 0; l < 3; l++) begin
      hier_words[l] = words[1+l];
      hier_new_words[l] = words[4+l];
    end
    fd = $fopen("hier_care.txt", "r");
    if (fd == 0) $fatal(1, "cannot open hier_care.txt");
    while ($fscanf(fd, "%d\n", value) == 1) hier_care.push_back(value);
    $fclose(fd);
    read_ts("hier.ts", hier_expected, hier_care.size());
    if (hier_limit > hier_care.size()) $fatal(1, "hier.txt: limit past the expected packets");
    $display("expected TS: %0d packets, compared whole from packet %0d to %0d", hier_care.size(),
             hier_must_from, hier_limit - 1);
  endtask

  // the TS from the first error-free data packet that the model sent, then
  // every packet in order; in a free slot a null, an errored packet of the
  // slot's layer or the sent packet itself is taken
  task automatic hier_compare(input expected_t got);
    int slot;
    if (!hier_check || hier_done) return;
    slot = out_index % slots;
    if (hier_next < 0) begin
      if (got.user[2] || got.user[1:0] == 2'd3) begin
        hier_skipped++;
        return;
      end
      foreach (hier_expected[k])
      if (hier_next < 0 && same(got, hier_expected[k])) begin
        if (k % slots != slot)
          $fatal(1, "scoreboard: packet %0d of the expected TS left in slot %0d", k, slot);
        if (k > hier_must_from)
          $fatal(1, "scoreboard: output begins at expected packet %0d, past packet %0d", k,
                 hier_must_from);
        hier_next = k + 1;
        hier_aligned_at = k;
        hier_out_offset = out_index - k;
        if (hier_step_at >= 0) pacing_step_due_out = hier_step_at + hier_out_offset;
        $display("scoreboard: output packet %0d is expected packet %0d (cycle %0d)", out_index, k,
                 cycle);
      end
      if (hier_next < 0) begin
        report_mismatch(slot, got, hier_expected[slot]);
        $fatal(1, "scoreboard: error-free data packet %0d (slot %0d) was not sent", out_index, slot);
      end
    end else begin
      if (hier_care[hier_next] == 2) begin
        if (got.user != 3'd3) begin
          // A's slots are the same in both banks, so A is still compared
          if (!hier_a_clean)
            $fatal(1, "scoreboard: expected packet %0d of layer %0d left with tuser %0d, not a null",
                   hier_next, hier_expected[hier_next].user[1:0], got.user);
          if (hier_wrong_bc < 4)
            $display("scoreboard: expected packet %0d of layer %0d left with tuser %0d, not a null (output %0d, cycle %0d)",
                     hier_next, hier_expected[hier_next].user[1:0], got.user, out_index, cycle);
          hier_wrong_bc++;
        end
        hier_nulled++;
      end else if (hier_care[hier_next] != 0 || (!got.user[2] && got.user[1:0] != 2'd3)) begin
        if (!same(got, hier_expected[hier_next])) begin
          if (hier_a_clean && hier_expected[hier_next].user[1:0] == 2'd0) begin
            if (hier_wrong_a < 16) begin
              report_mismatch(hier_next, got, hier_expected[hier_next]);
              $display("  layer A packet at output %0d, cycle %0d, symbol %0d", out_index, cycle,
                       symbol_now());
            end
            hier_wrong_a++;
          end else begin
            if (hier_wrong_bc < 4) report_mismatch(hier_next, got, hier_expected[hier_next]);
            if (!hier_defer_bc || hier_expected[hier_next].user[1:0] == 2'd0)
              $fatal(1, "scoreboard: TS differs from the model at expected packet %0d", hier_next);
            hier_wrong_bc++;
          end
        end
      end else begin
        if (got.user[1:0] != 2'd3 && got.user[1:0] != hier_expected[hier_next].user[1:0])
          $fatal(1, "scoreboard: expected packet %0d of layer %0d left with tuser %0d", hier_next,
                 hier_expected[hier_next].user[1:0], got.user);
        hier_free++;
      end
      hier_next++;
    end
    if (hier_next == hier_limit) begin
      hier_done = 1'b1;
      $display("scoreboard: expected packets %0d to %0d equal to the model, %0d free slots without the sent packet, %0d nulls in place of packets",
               hier_aligned_at, hier_limit - 1, hier_free, hier_nulled);
    end
  endtask

  // zk_vit service: a block of a layer is complete when its ring holds the
  // block's last tail step, and it leaves as 128 bytes of that layer in a row
  localparam int VIT_BLOCK_STEPS = 1024;
  localparam int VIT_FIRST_BLOCK_STEPS = 1088;
  localparam int VIT_BLOCK_BYTES = 128;

  typedef struct {
    int     layer;
    longint complete;
    longint first_byte;
  } vit_block_t;

  bit         vit_watch = 1'b0;
  int         vit_steps         [3];
  longint     vit_complete      [3] [$];
  int         vit_bytes         [3];
  bit         vit_ending        [3];
  int         vit_end_bytes     [3] [$];
  int         vit_streams       [3];
  int         vit_run_layer = -1;
  vit_block_t vit_served        [$];
  int         vit_blocks = 0;
  int         rs_packets        [3];
  int         rs_errored        [3];
  int         vit_most_after = 0;
  int         vit_most_between = 0;
  longint     vit_longest_wait = 0;

  always @(posedge clk) begin
    if (!rst_n || !dut.dp_rst_n) begin
      for (int l = 0; l < 3; l++) begin
        vit_steps[l] = 0;
        vit_complete[l] = {};
        vit_bytes[l] = 0;
        vit_ending[l] = 1'b0;
        vit_end_bytes[l] = {};
        vit_streams[l] = 0;
      end
      vit_run_layer = -1;
    end else if (vit_watch) begin
      for (int l = 0; l < LAYERS; l++) begin
        if (dut.layer_restart[l]) begin
          vit_steps[l] = 0;
          vit_complete[l] = {};
          vit_bytes[l] = 0;
          vit_ending[l] = 1'b0;
          vit_end_bytes[l] = {};
          if (vit_run_layer == l) vit_run_layer = -1;
        end
      end

      // steps accepted, invalid ones take no step number
      if (dut.llr_valid && dut.llr_ready && dut.llr_tag.valid) begin
        int l;
        l = int'(dut.llr_tag.layer);
        if (l >= LAYERS) $fatal(1, "zk_vit: step of layer %0d", l);
        if (!dut.layer_restart[l]) begin
          if (dut.llr_tag.frame_start && dut.u_vit.i_switch[l])
            $fatal(1, "zk_vit: switch of layer %0d in the cycle of its frame's first step, not before it",
                   l);
          if (dut.llr_tag.frame_start && vit_ending[l]) vit_end_stream(l);
          vit_steps[l]++;
          if (vit_steps[l] >= VIT_FIRST_BLOCK_STEPS &&
              (vit_steps[l] - VIT_FIRST_BLOCK_STEPS) % VIT_BLOCK_STEPS == 0)
            vit_complete[l].push_back(cycle);
        end
      end

      // zk_demap's end marker of a stopped layer ends a switched stream as well
      if (dut.llr_valid && dut.llr_ready && !dut.llr_tag.valid && dut.llr_tag.frame_start &&
          int'(dut.llr_tag.layer) < LAYERS && !dut.layer_restart[dut.llr_tag.layer] &&
          vit_ending[dut.llr_tag.layer]) begin
        $display("zk_vit: end marker of layer %0d at symbol %0d", dut.llr_tag.layer, symbol_now());
        vit_end_stream(int'(dut.llr_tag.layer));
      end

      // a restart in the cycle of the pulse cancels the switch
      for (int l = 0; l < LAYERS; l++)
        if (dut.u_vit.i_switch[l] && !dut.layer_restart[l]) vit_ending[l] = 1'b1;

      // a byte taken in its layer's restart cycle is the old stream's, and zk_rs drops it
      if (dut.byte_valid && dut.byte_ready && !dut.layer_restart[dut.byte_tag.layer])
        vit_byte(int'(dut.byte_tag.layer));

      if (dut.pkt_valid && dut.pkt_ready && dut.pkt_tag.packet_end && dut.pkt_tag.layer != 2'd3)
      begin
        rs_packets[int'(dut.pkt_tag.layer)]++;
        if (dut.pkt_tag.error) rs_errored[int'(dut.pkt_tag.layer)]++;
      end
    end
  end

  // where the stream of each layer stands, for a failure report
  task automatic hier_layer_summary();
    for (int l = 0; l < LAYERS; l++)
      $display("  layer %0d: %0d zk_vit steps and %0d bytes since its stream started, %0d streams ended by a switch, %0d zk_rs packets (%0d errored)",
               l, vit_steps[l], vit_bytes[l], vit_streams[l], rs_packets[l], rs_errored[l]);
    $display("  zk_vit: %0d blocks served, at most %0d blocks of other layers begun after a complete block, %0d served between, longest wait %0d clocks",
             vit_blocks, vit_most_after, vit_most_between, vit_longest_wait);
  endtask

  // end of a stream at the first frame start after a switch: every block
  // that holds a decoded byte and was not complete yet runs with the steps
  // there are, and the stream delivers the bytes of its whole octets only
  task automatic vit_end_stream(input int l);
    int total, complete;
    vit_ending[l] = 1'b0;
    total = (vit_steps[l] / 8 * 8 + VIT_BLOCK_STEPS - 1) / VIT_BLOCK_STEPS;
    complete = vit_steps[l] >= VIT_FIRST_BLOCK_STEPS ?
               (vit_steps[l] - VIT_FIRST_BLOCK_STEPS) / VIT_BLOCK_STEPS + 1 : 0;
    $display("zk_vit: stream %0d of layer %0d ended by a switch after %0d steps, %0d bytes in %0d blocks, %0d of them short",
             vit_streams[l], l, vit_steps[l], vit_steps[l] / 8, total, total - complete);
    for (int n = complete; n < total; n++) vit_complete[l].push_back(cycle);
    if (vit_end_bytes[l].size() > 0)
      $fatal(1, "zk_vit: stream of layer %0d ended while the one before it still waits for %0d of its %0d bytes",
             l, vit_end_bytes[l][0] - vit_bytes[l], vit_end_bytes[l][0]);
    if (vit_steps[l] / 8 > 0) vit_end_bytes[l].push_back(vit_steps[l] / 8);
    vit_steps[l] = 0;
    vit_streams[l]++;
  endtask

  task automatic vit_byte(input int l);
    vit_block_t block;
    int after, between;
    if (vit_run_layer >= 0 && vit_run_layer != l)
      $fatal(1, "zk_vit: byte of layer %0d inside a block of layer %0d at cycle %0d", l,
             vit_run_layer, cycle);
    if (vit_bytes[l] % VIT_BLOCK_BYTES == 0) begin
      if (vit_complete[l].size() == 0)
        $fatal(1, "zk_vit: block %0d of stream %0d of layer %0d left before its steps were in the ring",
               vit_bytes[l] / VIT_BLOCK_BYTES, vit_streams[l] - vit_end_bytes[l].size(), l);
      block.layer = l;
      block.complete = vit_complete[l].pop_front();
      block.first_byte = cycle;

      // blocks of other layers served while this one was complete; those
      // completed after it certainly started after it
      after   = 0;
      between = 0;
      foreach (vit_served[k])
      if (vit_served[k].layer != l && vit_served[k].first_byte > block.complete) begin
        between++;
        if (vit_served[k].complete > block.complete) after++;
      end
      if (after > 2)
        $fatal(1, "zk_vit: layer %0d waited for %0d blocks of other layers begun after its block was complete",
               l, after);
      if (after > vit_most_after) vit_most_after = after;
      if (between > vit_most_between) vit_most_between = between;
      if (cycle - block.complete > vit_longest_wait) vit_longest_wait = cycle - block.complete;
      vit_served.push_back(block);
      if (vit_served.size() > 16) void'(vit_served.pop_front());
      vit_blocks++;
      vit_run_layer = l;
    end
    vit_bytes[l]++;
    if (vit_bytes[l] % VIT_BLOCK_BYTES == 0) vit_run_layer = -1;

    // last byte of an ended stream, the next byte is byte 0 of the new one
    if (vit_end_bytes[l].size() > 0 && vit_bytes[l] == vit_end_bytes[l][0]) begin
      void'(vit_end_bytes[l].pop_front());
      vit_bytes[l] = 0;
      vit_run_layer = -1;
    end
  endtask

  // firmware

  // the model's slot map, with nulls in the slots of B and C for partial
  // reception
  task automatic hier_load_map(input int bank, input bit a_only);
    apb.write_ok(WINDOW_SLOT_MAP, 32'(8192 * bank));
    foreach (slot_map[k])
      apb.write_ok(WINDOW_SLOT_MAP + 16'h4, (a_only && (slot_map[k] == 1 || slot_map[k] == 2)) ?
                   32'd3 : 32'(slot_map[k]));
  endtask

  // the one step of the slot grid at a change of receive choice, at slot 0 of
  // the first multiplex frame whose frame-start symbol zk_fft transformed
  // with the new choice; without it the run goes on to the next frame, so
  // that a late step is reported where it falls
  task automatic hier_step_done();
    while (pacing_steps == 0 && out_index <= pacing_step_due_out + slots &&
           symbol_now() < first_symbol + sample_count / symbol_samples - 1)
      repeat (20000) @(negedge clk);
    if (pacing_steps != 1)
      $fatal(1, "scoreboard: %0d steps of the slot grid, one expected at expected packet %0d",
             pacing_steps, hier_step_at);
    if (pacing_step_out - hier_out_offset != hier_step_at)
      $fatal(1, "scoreboard: slot grid stepped at expected packet %0d, not at %0d",
             pacing_step_out - hier_out_offset, hier_step_at);
    if (pacing_step_wrong != "") $fatal(1, "%s", pacing_step_wrong);
    $display("slot grid stepped once, %0d samples at expected packet %0d, bound %0d",
             pacing_step_samples, hier_step_at, pacing_step_bound);
  endtask

  task automatic hier_release(input bit forced);
    int refused;
    reset_block(10);
    repeat (3) @(negedge clk);
    load_tables(refused);
    for (int l = 0; l < 3; l++) apb.write_ok(ADDR_FORCE_LAYER_A + 16'(4 * l), hier_words[l]);
    if (partial_rx) hier_load_map(0, 1'b1);
    apb.write_ok(ADDR_TS_START_DELAY, 32'(hier_delay));
    ts_delay_set = hier_delay;
    apb.write_ok(ADDR_IRQ_ENABLE, 32'hFFF);
    if (forced) begin
      apb.write_ok(ADDR_FORCE_CTRL, force_word(1'b0, 0));
      apb.write_ok(ADDR_CTRL, 32'h2);
    end else begin
      apb.write_ok(ADDR_CTRL, 32'h0);
    end
    player.start(spacing);
    $display("released at symbol %0d with %s", symbol_now(),
             forced ? (hier_tmcc_params ? "mode and GI forced" : "mode, GI and parameters forced")
             : "nothing forced");
  endtask

  task automatic hier_expect_layers(input logic [15:0] base, input logic [31:0] words[3],
                                    input string what);
    logic [31:0] data;
    for (int l = 0; l < 3; l++) begin
      apb.read_ok(base + 16'(4 * l), data);
      if (data[15:0] != words[l][15:0])
        $fatal(1, "%s of layer %0d reads 0x%04h, the model sent 0x%04h", what, l, data[15:0],
               words[l][15:0]);
    end
  endtask

  // interrupt status, cleared once read; every bit is enabled
  task automatic hier_irq(output logic [31:0] status);
    apb.read_ok(ADDR_IRQ_STATUS, status);
    if (status != 0 && !irq) $fatal(1, "o_irq low with IRQ_STATUS 0x%03h enabled", status);
    if (status != 0) apb.write_ok(ADDR_IRQ_STATUS, status);
    if (hier_frame_forced && status[IRQ_FRAME_LOCK])
      $fatal(1, "FRAME_LOCK at symbol %0d under forced frame timing", symbol_now());
    if ((status[IRQ_LOCK_LOST] && !hier_sp_optional) || status[IRQ_PARAM_MISMATCH] ||
        status[IRQ_SYMBOL_OVERRUN] || status[IRQ_TS_DROP] || status[IRQ_CFG_TMCC_CODE] ||
        status[IRQ_CFG_TDI_REGION])
      $fatal(1, "IRQ_STATUS 0x%03h at symbol %0d", status, symbol_now());
  endtask

  // frame boundary of a parameter switch: its interrupt comes in the last
  // symbol of a frame or the first few of the next
  task automatic hier_expect_boundary(input string what);
    int index;
    index = symbol_now() % FRAME_SYMBOLS;
    if (index > 3 && index < FRAME_SYMBOLS - 2)
      $fatal(1, "%s at symbol %0d, index %0d of its frame", what, symbol_now(), index);
  endtask

  // TS and zk_vit checks until the expected packets are out
  task automatic hier_stream(input int slip_expected);
    logic [31:0] status, irq_status;
    int limit, next_summary, slips_insert, slips_skip;
    bit sleep_wrong;
    longint slips_from;
    limit = first_symbol + int'((budget - 200000) / (longint'(symbol_samples) * spacing));
    if (limit > first_symbol + sample_count / symbol_samples - 1)
      limit = first_symbol + sample_count / symbol_samples - 1;
    next_summary = symbol_now() + 16;
    slips_insert = 0;
    slips_skip = 0;
    slips_from = -1;
    sleep_wrong = 1'b0;
    while (!hier_done) begin
      repeat (20000) @(negedge clk);
      poll_status(status);
      if (hier_switch_frame < 0) hier_irq(irq_status);
      if (hier_next >= 0) begin
        if (slips_from < 0) begin
          slips_from = player.played;
          slips_insert = hier_slips_insert;
          slips_skip = hier_slips_skip;
        end
        // listed once and failed at the end, so the TS is still compared
        if (dut.tdi_bank_sleep != TDI_BANKS'(hier_sleep) && !sleep_wrong) begin
          $display("zk_tdi banks asleep 0x%04h at symbol %0d, expected 0x%04h for the layers' delays",
                   dut.tdi_bank_sleep, symbol_now(), hier_sleep);
          sleep_wrong = 1'b1;
          deferred++;
        end
      end
      if (symbol_now() >= next_summary) begin
        chain_summary("progress");
        hier_layer_summary();
        next_summary += 16;
      end
      if (symbol_now() >= limit) begin
        chain_summary("at the last symbol of the run");
        hier_layer_summary();
        $fatal(1, "the expected packets did not come out (next %0d of %0d)", hier_next,
               hier_limit);
      end
    end
    chain_summary("expected packets out");
    hier_layer_summary();
    check_caught_up("end of the compared packets");
    if (vit_blocks == 0) $fatal(1, "zk_vit: no block served");
    if (slip_expected > 0) begin
      int inserted, skipped;
      inserted = hier_slips_insert - slips_insert;
      skipped  = hier_slips_skip - slips_skip;
      $display("window slips over %0d samples: %0d inserted, %0d skipped, %0d expected",
               player.played - slips_from, inserted, skipped,
               (player.played - slips_from) / slip_expected);
      if (inserted != 0 && skipped != 0) $fatal(1, "window slips in both directions");
      if ((inserted + skipped) * 10 < 9 * ((player.played - slips_from) / slip_expected) ||
          (inserted + skipped) * 10 > 11 * ((player.played - slips_from) / slip_expected) + 20)
        $fatal(1, "window slips %0d off the sampling offset", inserted + skipped);
    end
  endtask

  // forced mode, GI, parameters and frame timing
  task automatic test_hier_forced(input int slip_expected);
    slot_check = 1'b1;
    sink.ready_percent = 80;
    hier_release(1'b1);
    wait_locks(40);
    commit_frame(1'b1);
    hier_stream(slip_expected);
  endtask

  // nothing forced: locks, PARAM_SWITCH and the set from the TMCC
  task automatic test_hier_acquire();
    logic [31:0] status, irq_status, data;
    logic [3:0] seen;
    bit locked, switched;
    slot_check = 1'b1;
    sink.ready_percent = 80;
    hier_release(1'b0);
    seen = '0;
    locked = 1'b0;
    switched = 1'b0;
    while (!switched) begin
      repeat (1000) @(negedge clk);
      poll_status(status);
      hier_irq(irq_status);
      for (int b = 0; b < 4; b++) begin
        if (status[b] && !seen[b]) begin
          seen[b] = 1'b1;
          $display("STATUS bit %0d set at symbol %0d", b, symbol_now());
        end
        if (seen[b] && !status[b]) $fatal(1, "STATUS bit %0d fell at symbol %0d", b, symbol_now());
      end
      if (status[STATUS_OFFSET_LOCK] && !status[STATUS_GI_LOCK])
        $fatal(1, "offset lock without GI lock");
      if (status[STATUS_FRAME_LOCK] && !status[STATUS_OFFSET_LOCK])
        $fatal(1, "frame lock without offset lock");
      if (status[STATUS_GI_LOCK] &&
          (status[5:4] != 2'(case_mode - 1) || status[7:6] != 2'(case_gi)))
        $fatal(1, "STATUS shows mode %0d GI %0d, the case is mode %0d GI %0d", status[5:4] + 1,
               status[7:6], case_mode, case_gi);
      if (irq_status[IRQ_FRAME_LOCK]) begin
        if (!status[STATUS_FRAME_LOCK]) $fatal(1, "FRAME_LOCK interrupt without STATUS.FRAME_LOCK");
        // the lock comes with the second sync word, at index 16
        if (symbol_now() % FRAME_SYMBOLS < 16 || symbol_now() % FRAME_SYMBOLS > 19)
          $fatal(1, "FRAME_LOCK at symbol %0d, index %0d", symbol_now(),
                 symbol_now() % FRAME_SYMBOLS);
        locked = 1'b1;
        $display("FRAME_LOCK interrupt at symbol %0d", symbol_now());
      end
      if (irq_status[IRQ_PARAM_SWITCH]) begin
        if (!locked) $fatal(1, "PARAM_SWITCH before FRAME_LOCK");
        hier_expect_boundary("PARAM_SWITCH of the acquired set");
        hier_expect_layers(ADDR_TMCC_CURRENT_A, hier_words, "TMCC_CURRENT");
        apb.read_ok(ADDR_TMCC_INFO, data);
        if (data[3:0] != 4'hF || data[5] != hier_partial || data[15:12] != 4'd1)
          $fatal(1, "TMCC_INFO 0x%04h after the acquisition", data);
        switched = 1'b1;
        $display("PARAM_SWITCH at symbol %0d, TMCC_CURRENT and TMCC_INFO 0x%04h as sent",
                 symbol_now(), data);
      end
      if (symbol_now() > first_symbol + 4 * FRAME_SYMBOLS)
        $fatal(1, "no parameters by symbol %0d (STATUS 0x%03h)", symbol_now(), status);
    end
    if (seen != 4'hF) $fatal(1, "locks seen 0x%01h at the switch", seen);
    hier_stream(0);
  endtask

  // countdown switch with the mode, GI and frame timing forced and the
  // parameters from the TMCC
  task automatic test_hier_switch();
    logic [31:0] status, irq_status, data;
    int prior_epoch, marked_epoch;
    bit marked, switched, banked;
    slot_check = 1'b0;
    sink.ready_percent = 80;
    hier_tmcc_params = 1'b1;
    hier_release(1'b1);
    wait_locks(40);
    commit_frame(1'b1);
    marked = 1'b0;
    marked_epoch = -1;
    switched = 1'b0;
    banked = 1'b0;
    prior_epoch = -1;
    while (!hier_done) begin
      repeat (20000) @(negedge clk);
      poll_status(status);
      hier_irq(irq_status);
      apb.read_ok(ADDR_TMCC_INFO, data);
      if (int'(data[15:12]) != prior_epoch) begin
        $display("epoch %0d at symbol %0d, countdown %0d", data[15:12], symbol_now(), data[3:0]);
        prior_epoch = int'(data[15:12]);
      end
      // the bank for the countdown, once the acquired set streams
      if (!marked && count_data != 0) begin
        hier_expect_layers(ADDR_TMCC_CURRENT_A, hier_words, "TMCC_CURRENT");
        apb.write_ok(ADDR_SLOT_BANK, 32'h100);
        apb.expect_read(ADDR_SLOT_BANK, 32'h100);
        marked = 1'b1;
        marked_epoch = prior_epoch;
        $display("bank 1 marked ready for the countdown at symbol %0d", symbol_now());
      end else if (marked && !switched) begin
        if (irq_status[IRQ_CFG_SLOT_BANK])
          $fatal(1, "CFG_SLOT_BANK at symbol %0d with bank 1 ready", symbol_now());
        if (symbol_now() / FRAME_SYMBOLS == hier_switch_frame - 1 &&
            symbol_now() % FRAME_SYMBOLS > 40)
          hier_expect_layers(ADDR_TMCC_NEXT_A, hier_new_words, "TMCC_NEXT before the switch");
        if (irq_status[IRQ_PARAM_SWITCH]) begin
          hier_expect_boundary("PARAM_SWITCH of the countdown");
          if (symbol_now() / FRAME_SYMBOLS != hier_switch_frame &&
              symbol_now() + 2 < hier_switch_frame * FRAME_SYMBOLS)
            $fatal(1, "PARAM_SWITCH at symbol %0d, the switch is at frame %0d", symbol_now(),
                   hier_switch_frame);
          hier_expect_layers(ADDR_TMCC_CURRENT_A, hier_new_words, "TMCC_CURRENT after the switch");
          apb.read_ok(ADDR_TMCC_INFO, data);
          if (int'(data[15:12]) != (marked_epoch + 1) % 16 || data[3:0] != 4'hF)
            $fatal(1, "TMCC_INFO 0x%04h after the switch, epoch %0d before it", data, marked_epoch);
          switched = 1'b1;
          $display("countdown PARAM_SWITCH at symbol %0d, TMCC_CURRENT as sent", symbol_now());
        end else if (symbol_now() > hier_switch_frame * FRAME_SYMBOLS + 3) begin
          $fatal(1, "no PARAM_SWITCH by symbol %0d", symbol_now());
        end
      end else if (switched && !banked) begin
        if (irq_status[IRQ_CFG_SLOT_BANK]) $fatal(1, "CFG_SLOT_BANK at the countdown switch");
        if (irq_status[IRQ_SLOT_SWITCH]) begin
          apb.expect_read(ADDR_SLOT_BANK, 32'h001, 32'h111);
          banked = 1'b1;
          $display("SLOT_SWITCH at symbol %0d, bank 1 active", symbol_now());
        end
      end
      if (symbol_now() >= first_symbol + sample_count / symbol_samples - 1) begin
        chain_summary("at the last symbol of the run");
        hier_layer_summary();
        $fatal(1, "the expected packets did not come out (next %0d of %0d)", hier_next,
               hier_limit);
      end
    end
    if (!banked) $fatal(1, "no SLOT_SWITCH before the last compared packet");
    chain_summary("expected packets out");
    hier_layer_summary();
  endtask

  // full to partial reception while every layer decodes: bank 1 of the slot
  // map gives nulls in the slots of B and C, and PARTIAL_RX is committed in
  // the frame before hier_switch_frame
  task automatic test_hier_partial_switch();
    logic [31:0] status, irq_status, data;
    int prior_epoch, b_packets, c_packets;
    bit committed, switched, banked;
    slot_check = 1'b0;
    sink.ready_percent = 80;
    pacing_watch = 1'b1;
    pacing_step_defer = 1'b1;
    hier_release(1'b1);
    wait_locks(40);
    commit_frame(1'b1);
    hier_load_map(1, 1'b1);
    apb.write_ok(ADDR_SLOT_BANK, 32'h300);
    apb.expect_read(ADDR_SLOT_BANK, 32'h300);
    $display("bank 1 loaded with nulls for B and C, ready for a commit");
    committed = 1'b0;
    switched = 1'b0;
    banked = 1'b0;
    prior_epoch = -1;
    b_packets = 0;
    c_packets = 0;
    while (!hier_done) begin
      repeat (20000) @(negedge clk);
      poll_status(status);
      hier_irq(irq_status);
      if (hier_a_clean) hier_check_a($sformatf("symbol %0d", symbol_now()));
      if (!committed && symbol_now() / FRAME_SYMBOLS == hier_switch_frame - 1 &&
          symbol_now() % FRAME_SYMBOLS >= 100) begin
        if (rs_packets[1] == 0 || (hier_layer_used(2) && rs_packets[2] == 0))
          $fatal(1, "B and C not decoding before the switch (%0d and %0d packets)", rs_packets[1],
                 rs_packets[2]);
        apb.read_ok(ADDR_TMCC_INFO, data);
        prior_epoch = int'(data[15:12]);
        partial_rx = 1'b1;
        commit_frame(1'b1);
        expect_pacing_step(-1);
        committed = 1'b1;
      end else if (committed && !switched) begin
        if (irq_status[IRQ_CFG_SLOT_BANK]) $fatal(1, "CFG_SLOT_BANK before the switch");
        if (irq_status[IRQ_PARAM_SWITCH]) begin
          hier_expect_boundary("PARAM_SWITCH into partial reception");
          if (symbol_now() / FRAME_SYMBOLS != hier_switch_frame &&
              symbol_now() + 2 < hier_switch_frame * FRAME_SYMBOLS)
            $fatal(1, "PARAM_SWITCH at symbol %0d, the switch is at frame %0d", symbol_now(),
                   hier_switch_frame);
          apb.read_ok(ADDR_TMCC_INFO, data);
          if (int'(data[15:12]) != (prior_epoch + 1) % 16 || !data[5])
            $fatal(1, "TMCC_INFO 0x%04h after the switch, epoch %0d before it", data, prior_epoch);
          switched = 1'b1;
          b_packets = rs_packets[1];
          c_packets = rs_packets[2];
          $display("PARAM_SWITCH into partial reception at symbol %0d", symbol_now());
        end else if (symbol_now() > hier_switch_frame * FRAME_SYMBOLS + 3) begin
          $fatal(1, "no PARAM_SWITCH by symbol %0d", symbol_now());
        end
      end else if (switched && !banked) begin
        if (irq_status[IRQ_CFG_SLOT_BANK]) $fatal(1, "CFG_SLOT_BANK at the commit switch");
        if (irq_status[IRQ_SLOT_SWITCH]) begin
          apb.expect_read(ADDR_SLOT_BANK, 32'h001, 32'h111);
          banked = 1'b1;
          $display("SLOT_SWITCH at symbol %0d, bank 1 active", symbol_now());
        end
      end
      if (switched && symbol_now() > hier_switch_frame * FRAME_SYMBOLS + 8 && !dut.prune)
        $fatal(1, "no pruning in partial reception at symbol %0d", symbol_now());
      if (symbol_now() >= first_symbol + sample_count / symbol_samples - 1) begin
        chain_summary("at the last symbol of the run");
        hier_layer_summary();
        $fatal(1, "the expected packets did not come out (next %0d of %0d)", hier_next,
               hier_limit);
      end
    end
    hier_a_done();
    if (!banked) $fatal(1, "no SLOT_SWITCH before the last compared packet");
    if (hier_nulled == 0) $fatal(1, "no slot of B or C compared as a null");
    chain_summary("expected packets out");
    hier_layer_summary();
    $display("zk_rs packets after the switch: %0d of B, %0d of C", rs_packets[1] - b_packets,
             rs_packets[2] - c_packets);
    hier_step_done();
    if (hier_wrong_bc != 0)
      $fatal(1, "scoreboard: %0d compared slots of B and C differ from the model", hier_wrong_bc);
  endtask

  // partial to full reception while A decodes: the run starts with bank 0
  // giving nulls for B and C, PARTIAL_RX is cleared in the frame before
  // hier_switch_frame, and bank 1 holds the whole map for that commit
  task automatic test_hier_partial_leave();
    logic [31:0] status, irq_status, data;
    int prior_epoch, b_packets, c_packets;
    bit committed, switched, banked;
    slot_check = 1'b0;
    sink.ready_percent = 80;
    partial_rx = 1'b1;
    pacing_watch = 1'b1;
    pacing_step_defer = 1'b1;
    hier_defer_bc = 1'b1;
    hier_release(1'b1);
    wait_locks(40);
    commit_frame(1'b1);
    hier_load_map(1, 1'b0);
    apb.write_ok(ADDR_SLOT_BANK, 32'h300);
    apb.expect_read(ADDR_SLOT_BANK, 32'h300);
    $display("bank 0 with nulls for B and C in use, bank 1 loaded whole, ready for a commit");
    committed = 1'b0;
    switched = 1'b0;
    banked = 1'b0;
    prior_epoch = -1;
    b_packets = 0;
    c_packets = 0;
    while (!hier_done) begin
      repeat (20000) @(negedge clk);
      poll_status(status);
      hier_irq(irq_status);
      if (hier_a_clean) hier_check_a($sformatf("symbol %0d", symbol_now()));
      if (hier_sp_optional) leave_dqpsk_poll(status, irq_status, switched);
      if (!committed && symbol_now() / FRAME_SYMBOLS == hier_switch_frame - 1 &&
          symbol_now() % FRAME_SYMBOLS >= hier_commit_index) begin
        if (rs_packets[1] != 0 || rs_packets[2] != 0)
          $fatal(1, "B and C decoding in partial reception (%0d and %0d packets)", rs_packets[1],
                 rs_packets[2]);
        if (!dut.prune) $fatal(1, "no pruning in partial reception at symbol %0d", symbol_now());
        apb.read_ok(ADDR_TMCC_INFO, data);
        prior_epoch = int'(data[15:12]);
        partial_rx = 1'b0;
        commit_frame(1'b1);
        expect_pacing_step(1);
        committed = 1'b1;
      end else if (committed && !switched) begin
        if (irq_status[IRQ_CFG_SLOT_BANK]) $fatal(1, "CFG_SLOT_BANK before the switch");
        if (irq_status[IRQ_PARAM_SWITCH]) begin
          hier_expect_boundary("PARAM_SWITCH out of partial reception");
          if (symbol_now() / FRAME_SYMBOLS != hier_switch_frame &&
              symbol_now() + 2 < hier_switch_frame * FRAME_SYMBOLS)
            $fatal(1, "PARAM_SWITCH at symbol %0d, the switch is at frame %0d", symbol_now(),
                   hier_switch_frame);
          apb.read_ok(ADDR_TMCC_INFO, data);
          if (int'(data[15:12]) != (prior_epoch + 1) % 16 || !data[5])
            $fatal(1, "TMCC_INFO 0x%04h after the switch, epoch %0d before it", data, prior_epoch);
          switched = 1'b1;
          b_packets = rs_packets[1];
          c_packets = rs_packets[2];
          $display("PARAM_SWITCH out of partial reception at symbol %0d", symbol_now());
        end else if (symbol_now() > hier_switch_frame * FRAME_SYMBOLS + 3) begin
          $fatal(1, "no PARAM_SWITCH by symbol %0d", symbol_now());
        end
      end else if (switched && !banked) begin
        if (irq_status[IRQ_CFG_SLOT_BANK]) $fatal(1, "CFG_SLOT_BANK at the commit switch");
        if (irq_status[IRQ_SLOT_SWITCH]) begin
          apb.expect_read(ADDR_SLOT_BANK, 32'h001, 32'h111);
          banked = 1'b1;
          $display("SLOT_SWITCH at symbol %0d, bank 1 active", symbol_now());
        end
      end
      if (switched && symbol_now() > hier_switch_frame * FRAME_SYMBOLS + 8 && dut.prune)
        $fatal(1, "pruning on in full reception at symbol %0d", symbol_now());
      if (symbol_now() >= first_symbol + sample_count / symbol_samples - 1) begin
        chain_summary("at the last symbol of the run");
        hier_layer_summary();
        $fatal(1, "the expected packets did not come out (next %0d of %0d)", hier_next,
               hier_limit);
      end
    end
    hier_a_done();
    if (!banked) $fatal(1, "no SLOT_SWITCH before the last compared packet");
    if (hier_nulled == 0) $fatal(1, "no slot of B or C compared as a null");
    chain_summary("expected packets out");
    hier_layer_summary();
    $display("zk_rs packets after the switch: %0d of B, %0d of C", rs_packets[1] - b_packets,
             rs_packets[2] - c_packets);
    if (hier_wrong_bc != 0)
      $display("scoreboard: %0d compared packets of B and C differ from the model", hier_wrong_bc);
    hier_step_done();
    if (hier_wrong_bc != 0)
      $fatal(1, "scoreboard: %0d compared packets of B and C differ from the model", hier_wrong_bc);
    if (rs_packets[1] == b_packets || (hier_layer_used(2) && rs_packets[2] == c_packets))
      $fatal(1, "B or C delivered nothing after the switch");
  endtask

  task automatic hier_a_done();
    if (!hier_a_clean) return;
    if (hier_wrong_a != 0) begin
      chain_summary("end of the run");
      $fatal(1, "scoreboard: %0d compared packets of layer A differ from the model", hier_wrong_a);
    end
    hier_check_a("end of the run", 1'b1);
    $display("layer A: no packet with the error flag, RS_UNCORRECTABLE 0, every compared packet equal to the model");
  endtask

  task automatic test_hier();
    // with +boundary_dump the unit boundaries are logged as in the boundary tests
    if ($test$plusargs("boundary_dump")) boundary_open();
    hier_read();
    hier_check = 1'b1;
    vit_watch  = 1'b1;
    case (test_name)
      "hier_acquire": test_hier_acquire();
      "hier_switch_b", "hier_switch_b_erased", "hier_switch_b_mixed": test_hier_switch();
      "hier_partial_switch": test_hier_partial_switch();
      "hier_partial_leave": test_hier_partial_leave();
      "hier_partial_switch_64qam": begin
        hier_a_clean = 1'b1;
        test_hier_partial_switch();
      end
      "hier_partial_leave_64qam": begin
        hier_a_clean = 1'b1;
        test_hier_partial_leave();
      end
      "hier_partial_leave_dqpsk", "hier_partial_leave_dqpsk_ab": test_leave_dqpsk();
      "hier_switch_a_dqpsk", "hier_switch_a_coherent", "hier_switch_mixed_i2", "hier_broadcast":
      test_layers();
      "hier_sp_one_coherent", "hier_sp_one_coherent_partial": test_hier_sp();
      "hier_acquire_mixed", "hier_acquire_partial_mode2": test_hier_mix();
      "hier_sp_unknown_one_coherent", "hier_sp_unknown_dqpsk13": test_hier_sp_unknown();
      // +100 ppm: one slip every 10,000 samples
      "hier_ppm100": test_hier_forced(10000);
      default: test_hier_forced(0);
    endcase
    if (hier_aligned_at > hier_must_from)
      $fatal(1, "compared from expected packet %0d, not %0d", hier_aligned_at, hier_must_from);
    if (hier_impulse_symbol >= 0) hier_impulse_check();
    mer_at_end();
  endtask
