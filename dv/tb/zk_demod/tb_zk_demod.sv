module tb_zk_demod;

  import zk_build_pkg::*;
  import zk_regs_pkg::*;
  import zk_demod_tb_pkg::*;
  localparam int FRAME_SYMBOLS = 204;
  localparam logic [31:0] ID_VALUE = {16'h5A4B, 8'h10, 4'(LAYERS), 3'b000, SMALL_BUILD};
  localparam int STATUS_GI_LOCK = 0;
  localparam int STATUS_OFFSET_LOCK = 1;
  localparam int STATUS_SP_LOCK = 2;
  localparam int STATUS_FRAME_LOCK = 3;
  localparam int STATUS_DP_RUNNING = 8;
  localparam logic [31:0] UNUSED_LAYER = 32'h0000_0077;
  localparam logic [15:0] WINDOW_PILOT_REF = 16'h0220;
  localparam logic [15:0] WINDOW_TMCC_CODES = 16'h0260;
  localparam logic [15:0] WINDOW_ED_SEED = 16'h0270;
  localparam logic [15:0] WINDOW_SLOT_MAP = 16'h0280;
  localparam logic [15:0] WINDOW_TDI_DELAY = 16'h0230;
  localparam logic [15:0] WINDOW_CARRIER_RAND = 16'h0200;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic bb_valid;
  logic [11:0] bb_i, bb_q;
  logic ts_tvalid, ts_tready, ts_tlast;
  logic [7:0] ts_tdata;
  logic [2:0] ts_tuser;
  logic       irq;

  // +test_mode opens every clock gate for the whole run
  logic       test_mode;
  initial test_mode = $test$plusargs("test_mode");

  zk_apb_if apb (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zk_demod dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_test_mode  (test_mode),
      .i_bb_valid   (bb_valid),
      .i_bb_i       (bb_i),
      .i_bb_q       (bb_q),
      .o_ts_tvalid  (ts_tvalid),
      .i_ts_tready  (ts_tready),
      .o_ts_tdata   (ts_tdata),
      .o_ts_tlast   (ts_tlast),
      .o_ts_tuser   (ts_tuser),
      .i_apb_psel   (apb.psel),
      .i_apb_penable(apb.penable),
      .i_apb_pwrite (apb.pwrite),
      .i_apb_paddr  (apb.paddr),
      .i_apb_pwdata (apb.pwdata),
      .i_apb_pstrb  (apb.pstrb),
      .i_apb_pprot  (apb.pprot),
      .o_apb_prdata (apb.prdata),
      .o_apb_pready (apb.pready),
      .o_apb_pslverr(apb.pslverr),
      .o_irq        (irq)
  );

  zk_bb_player player (
      .i_clk  (clk),
      .o_valid(bb_valid),
      .o_i    (bb_i),
      .o_q    (bb_q)
  );

  zk_axis_sink sink (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_tvalid(ts_tvalid),
      .o_tready(ts_tready),
      .i_tdata (ts_tdata),
      .i_tlast (ts_tlast),
      .i_tuser (ts_tuser)
  );

  // irq is a level from a flop
  a_irq_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(irq));
  a_irq_low_in_reset :
  assert property (@(posedge clk) cycle > 2 && !rst_n && $past(!rst_n) |-> !irq);

  // test settings
  string  test_name;
  int     deferred = 0;
  int     ts_delay_set = 16;
  longint budget = 1000000;
  longint cycle = 0;
  int     spacing = SMALL_BUILD ? 48 : 24;
  // slots are timed on the recovered samples, which run ahead of the input
  // strobes by the case's sampling offset
  int     pacing_ppm = 50;
  // symbols allowed for GI and offset lock after the release
  int     lock_symbols = 40;
  bit     partial_rx = 1'b0;

  // stimulus description written by gen.py
  int first_symbol, symbol_samples, sample_count, case_mode, case_gi, slots;
  int check_packets, known_packets;
  int          slot_map       [$];

  // readback sample of the table load
  logic [15:0] readback_window[$];
  logic [15:0] readback_index [$];
  logic [31:0] readback_data  [$];

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > budget) $fatal(1, "watchdog: %0d clocks spent, test budget exceeded", cycle);
  end

  // scoreboard

  typedef struct {
    byte unsigned data[PACKET_BYTES];
    logic [2:0]   user;
  } expected_t;

  expected_t expected               [$];
  expected_t known                  [$];

  bit        slot_check = 1'b0;
  bit        content_check = 1'b0;
  int        out_index = 0;
  longint    out_first_sample = -1;
  longint    out_first_cycle = -1;
  // output index of the compared list's packet 0, which is negative when the
  // output starts after the first listed frame
  bit        aligned = 1'b0;
  int        aligned_at = 0;
  int        compared = 0;
  int        first_data_packet = -1;
  int count_null = 0, count_late = 0, count_data = 0, count_error = 0, count_error_a = 0;
  int        matched_known = 0;
  bit        compare_done = 1'b0;
  int        restarts = 0;
  int        started_base = 0;
  int        first_expected_data = 0;
  bit        compare_any = 1'b0;
  int        logged_data = 0;
  int        known_first_frame = 0;
  int        compare_limit = 0;
  expected_t history                 [$];

  function automatic bit is_null(input byte unsigned data[PACKET_BYTES]);
    if (data[0] != 8'h47 || data[1] != 8'h1F || data[2] != 8'hFF || data[3] != 8'h10) return 1'b0;
    for (int k = 4; k < PACKET_BYTES; k++) if (data[k] != 8'hFF) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit same(input expected_t a, input expected_t b);
    if (a.user != b.user) return 1'b0;
    for (int k = 0; k < PACKET_BYTES; k++) if (a.data[k] != b.data[k]) return 1'b0;
    return 1'b1;
  endfunction

  // at the player's spacing, which a test may change during the run
  function automatic longint sample_at(input longint at_cycle);
    return player.sample_at(at_cycle);
  endfunction

  // An output frame starts at the frame-start carrier leaving zk_pilot
  // (doc/ts.rst), whose latency is fixed in clocks, so a new sample spacing
  // moves the next frame's slots by the change of that latency in samples.
  // The slot pacing is then measured again from the next packet in slot 0.
  bit pacing_anchor_due = 1'b0;

  task automatic change_spacing(input int clocks_per_sample);
    player.set_spacing(clocks_per_sample);
    pacing_anchor_due = 1'b1;
    $display("%0d clocks per sample from symbol %0d", clocks_per_sample, symbol_now());
  endtask

  // A change of receive choice changes zk_fft's clocks per symbol, so the
  // grid steps once at slot 0 of a frame, earlier into partial reception
  // (direction -1) and later out of it (doc/ts.rst). The step is measured in
  // clocks from the packet before, one slot earlier, so that the drift of the
  // recovered samples over a frame stays out of it.
  localparam int PRUNE_STEP_CLOCKS[3] = '{3609, 5505, 16545};
  localparam int PACING_SLACK = 4;

  bit     pacing_watch = 1'b0;
  int     pacing_step_direction = 0;
  int     pacing_step_bound = 0;
  int     pacing_steps = 0;
  int     pacing_step_out = -1;
  int     pacing_step_due_out = -1;
  int     pacing_step_samples = 0;
  // window moves of zk_sync that fall inside the step, which a test sets when
  // they do; they move the received frame start on top of the pruning step
  int     pacing_step_moves = 0;
  // a wrong step is kept for the end of the run when deferred, so that the
  // packets after it are still compared
  bit     pacing_step_defer = 1'b0;
  string  pacing_step_wrong = "";
  int     pacing_last_out = -1;
  longint pacing_last_offset = 0;
  longint pacing_last_cycle = 0;

  task automatic expect_pacing_step(input int direction);
    string way;
    way = direction < 0 ? "earlier" : "later";
    pacing_step_direction = direction;
    pacing_step_bound = (PRUNE_STEP_CLOCKS[case_mode-1] + spacing - 1) / spacing + 1;
    $display("slot grid step %s by at most %0d samples expected from symbol %0d", way,
             pacing_step_bound, symbol_now());
  endtask

  task automatic pacing_step_check(input longint first_cycle);
    longint offset, drift, step_clocks;
    int step;
    string wrong;
    offset = sample_at(first_cycle) - out_first_sample - longint'(out_index) * SLOT_SAMPLES;
    if (pacing_last_out < 0) begin
      pacing_last_out = out_index;
      pacing_last_offset = offset;
      pacing_last_cycle = first_cycle;
      return;
    end
    drift = PACING_SLACK +
        longint'(out_index - pacing_last_out) * SLOT_SAMPLES * pacing_ppm / 1000000;
    if (offset - pacing_last_offset <= drift && pacing_last_offset - offset <= drift) begin
      pacing_last_out = out_index;
      pacing_last_offset = offset;
      pacing_last_cycle = first_cycle;
      return;
    end
    if (out_index % slots != 0)
      $fatal(1, "scoreboard: packet %0d (slot %0d) left %0d samples off the grid of packet %0d",
             out_index, out_index % slots, offset - pacing_last_offset, pacing_last_out);
    step_clocks = first_cycle - pacing_last_cycle -
        longint'(out_index - pacing_last_out) * SLOT_SAMPLES * spacing;
    step = int'((step_clocks + (step_clocks < 0 ? -spacing : spacing) / 2) / spacing);
    $display("scoreboard: slot grid step of %0d clocks (%0d samples) at packet %0d, symbol %0d",
             step_clocks, step, out_index, symbol_now());
    if (pacing_steps != 0)
      $fatal(1, "scoreboard: second step of the slot grid at packet %0d, the first at packet %0d",
             out_index, pacing_step_out);
    if (pacing_step_moves != 0)
      $display("scoreboard: %0d samples of the step from window moves, %0d from the change",
               pacing_step_moves, step - pacing_step_moves);
    step -= pacing_step_moves;
    wrong = "";
    if (pacing_step_direction == 0) wrong = ", with no change of receive choice";
    else if ((step < 0) != (pacing_step_direction < 0))
      wrong = ", against the direction of the change";
    if (step > pacing_step_bound || -step > pacing_step_bound)
      wrong = {wrong, $sformatf(", beyond the bound of %0d", pacing_step_bound)};
    if (pacing_step_due_out >= 0 && out_index != pacing_step_due_out)
      wrong = {wrong, $sformatf(", due at packet %0d", pacing_step_due_out)};
    if (wrong != "") begin
      if (!pacing_step_defer)
        $fatal(1, "scoreboard: slot grid stepped %0d samples at packet %0d%s", step, out_index,
               wrong);
      pacing_step_wrong = $sformatf("scoreboard: slot grid stepped %0d samples at packet %0d%s",
                                    step, out_index, wrong);
      $display("%s", pacing_step_wrong);
    end
    pacing_steps++;
    pacing_step_out = out_index;
    pacing_step_samples = step;
    out_first_sample += offset - pacing_last_offset;
    pacing_last_out = out_index;
    pacing_last_cycle = first_cycle;
  endtask

  function automatic string header(input expected_t p);
    return $sformatf("%02h %02h %02h %02h tuser %0d", p.data[0], p.data[1], p.data[2], p.data[3],
                     p.user);
  endfunction

  task automatic report_mismatch(input int index, input expected_t got, input expected_t want);
    int first_byte;
    first_byte = -1;
    for (int k = 0; k < PACKET_BYTES; k++)
      if (got.data[k] != want.data[k] && first_byte < 0) first_byte = k;
    $display("scoreboard: packet %0d of the compared frame differs", index);
    $display("  expected %s", header(want));
    $display("  seen     %s", header(got));
    if (first_byte >= 0)
      $display(
          "  first wrong byte %0d: expected 0x%02h, seen 0x%02h",
          first_byte,
          want.data[first_byte],
          got.data[first_byte]
      );
  endtask

  // output restarts at slot 0 after every reset
  task automatic scoreboard_restart();
    out_index = 0;
    out_first_sample = -1;
    out_first_cycle = -1;
    started_base = sink.packets_started;
    restarts++;
  endtask

  int compare_first = 0;

  // the whole frame from its slot 0
  task automatic align_frame(input expected_t got, input longint at_cycle);
    aligned = 1'b1;
    aligned_at = out_index - first_expected_data;
    // listed and failed at the end, so the order of the rest is still compared
    if (aligned_at % slots != 0) begin
      $display("scoreboard: the compared frame starts at slot %0d of an output frame, not slot 0",
               aligned_at % slots);
      deferred++;
      compared = first_expected_data + 1;
      return;
    end
    if (history.size() < first_expected_data + 1)
      $fatal(1, "scoreboard: the compared frame started before the output did");
    for (int k = 0; k < first_expected_data; k++) begin
      expected_t prior;
      prior = history[history.size()-1-first_expected_data+k];
      if (!same(prior, expected[k])) begin
        report_mismatch(k, prior, expected[k]);
        $fatal(1, "scoreboard: wrong packet before the first data packet of the frame");
      end
    end
    compared = first_expected_data + 1;
    compare_first = 0;
    $display("scoreboard: compared frame starts at output packet %0d (cycle %0d)", aligned_at,
             at_cycle);
  endtask

  // from the first error-free data packet on, which must sit in its own slot
  task automatic align_any(input expected_t got);
    int slot;
    if (got.user != 3'd0) return;
    slot = out_index % slots;
    foreach (expected[k])
      if (same(got, expected[k])) begin
        if (k % slots != slot)
          $fatal(1, "scoreboard: packet %0d of the model's frame left in slot %0d", k, slot);
        aligned = 1'b1;
        aligned_at = out_index - k;
        compared = k + 1;
        compare_first = k;
        if (compare_limit != 0) compare_limit += k;
        $display("scoreboard: output packet %0d is packet %0d of the model's frame", out_index, k);
        return;
      end
    // zk_rs delivers the first frame of a start from its packet 11, so an error-free packet of
    // an earlier frame of the model may come first, in its own slot
    foreach (known[k])
      if (same(got, known[k]) && k % slots == slot) begin
        $display("scoreboard: output packet %0d is packet %0d of the model's frame %0d, before the compared frame",
                 out_index, k % slots, known_first_frame + k / slots);
        return;
      end
    report_mismatch(slot, got, expected[slot]);
    $fatal(1, "scoreboard: error-free data packet %0d (slot %0d) is no packet of the model's frame",
           out_index, slot);
  endtask

  `include "zk_demod_path_tests.svh"
  `include "zk_demod_hier_tests.svh"
  `include "zk_demod_layer_tests.svh"
  `include "zk_demod_sp_tests.svh"
  `include "zk_demod_sp_unknown_tests.svh"
  `include "zk_demod_leave_tests.svh"
  `include "zk_demod_mix_tests.svh"

  task automatic check_packet(input packet_t p);
    expected_t got;
    int slot;
    got.user = p.user;
    foreach (got.data[k]) got.data[k] = p.data[k];

    // packet kinds
    if (p.user[1:0] == 2'd3) begin
      if (!is_null(got.data))
        $fatal(
            1, "scoreboard: null packet %0d (tuser %0d) is not the null pattern", out_index, p.user
        );
      if (p.user[2]) count_late++;
      else count_null++;
    end else begin
      if (int'(p.user[1:0]) >= LAYERS)
        $fatal(
            1,
            "scoreboard: packet %0d of layer %0d on a %0d-layer build",
            out_index,
            p.user[1:0],
            LAYERS
        );
      if (p.user[2] && !p.data[1][7])
        $fatal(1, "scoreboard: packet %0d flagged with an error has TEI clear", out_index);
      if (p.user[2]) count_error++;
      else count_data++;
      if (p.user == 3'd4) count_error_a++;
      if (first_data_packet < 0) first_data_packet = sink.packets;
      begin
        int found;
        found = -1;
        foreach (known[k]) if (found < 0 && same(got, known[k])) found = k;
        if (found >= 0) matched_known++;
        if (logged_data < 12 && known.size() != 0) begin
          logged_data++;
          $display("data packet at output %0d (slot %0d) left in symbol %0d +%0d: %s, %s",
                   out_index, out_index % slots, first_symbol + sample_at(p.first_cycle
                   ) / symbol_samples, sample_at(p.first_cycle) % symbol_samples, header(got),
                   found < 0 ? "no transmitted packet" : $sformatf
                   ("packet %0d of the model's frame %0d", found % slots,
                    known_first_frame + found / slots));
        end
      end
    end

    // slot order and pacing
    if (out_index == 0) begin
      out_first_sample = sample_at(p.first_cycle);
      out_first_cycle  = p.first_cycle;
      $display("first packet of the run left in symbol %0d +%0d",
               first_symbol + out_first_sample / symbol_samples, out_first_sample % symbol_samples);
    end
    if (slot_check) begin
      slot = out_index % slots;
      if (slot_map[slot] == 3 && p.user != 3'd3)
        $fatal(
            1,
            "scoreboard: slot %0d is a null slot but packet %0d has tuser %0d",
            slot,
            out_index,
            p.user
        );
      if (slot_map[slot] != 3 && p.user[1:0] != 2'(slot_map[slot]) && p.user != 3'd7)
        $fatal(
            1,
            "scoreboard: slot %0d belongs to layer %0d but packet %0d has tuser %0d",
            slot,
            slot_map[slot],
            out_index,
            p.user
        );
    end
    if (pacing_watch && !pacing_anchor_due) pacing_step_check(p.first_cycle);
    if (pacing_anchor_due) begin
      if (out_index % slots == 0) begin
        out_first_sample = sample_at(p.first_cycle) - longint'(out_index) * SLOT_SAMPLES;
        pacing_anchor_due = 1'b0;
        $display("slot pacing taken again from packet %0d at slot 0", out_index);
      end
    end else if (sample_at(
            p.first_cycle
        ) - out_first_sample <
            longint'(out_index) * SLOT_SAMPLES - 2 - (longint'(out_index) * SLOT_SAMPLES) * pacing_ppm / 1000000)
      $fatal(
          1,
          "scoreboard: packet %0d left at sample %0d, before its slot fell due",
          out_index,
          sample_at(
              p.first_cycle
          ) - out_first_sample
      );

    // in-order comparison with the model
    if (content_check && !compare_done) begin
      if (!aligned) begin
        history.push_back(got);
        if (history.size() > slots) void'(history.pop_front());
        if (compare_any) align_any(got);
        else if (same(got, expected[first_expected_data])) align_frame(got, p.first_cycle);
      end else begin
        if (!same(got, expected[compared])) begin
          report_mismatch(compared, got, expected[compared]);
          $fatal(1, "scoreboard: TS differs from the model at packet %0d of the compared frame",
                 compared);
        end
        compared++;
      end
      if (aligned && (compared == expected.size() || compared == compare_limit)) begin
        compare_done = 1'b1;
        $display("scoreboard: packets %0d to %0d of the frame equal to the model", compare_first,
                 compared - 1);
      end
    end
    order_packet(got);
    hier_compare(got);
    restart_packet_check(got, p.first_cycle);
    out_index++;
  endtask

  initial begin
    forever begin
      @(negedge clk);
      while (sink.done.size() != 0) check_packet(sink.done.pop_front());
    end
  end

  // packets due since the first one of this run against those started
  task automatic check_caught_up(input string where);
    longint due;
    int started;
    if (out_first_sample < 0) $fatal(1, "%s: no packet has left yet", where);
    due = (sample_at(cycle) - out_first_sample) / SLOT_SAMPLES + 1;
    started = sink.packets_started - started_base;
    $display("%s: %0d slots due, %0d packets started", where, due, started);
    if (started + 1 < due)
      $fatal(1, "%s: output is %0d slots behind its timer", where, due - started);
  endtask

  // files

  task automatic read_stim();
    int fd;
    int n;
    fd = $fopen("stim.txt", "r");
    if (fd == 0) $fatal(1, "cannot open stim.txt");
    n = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d",
        first_symbol,
        symbol_samples,
        sample_count,
        case_mode,
        case_gi,
        slots,
        check_packets,
        known_packets
    );
    if (n != 8) $fatal(1, "stim.txt: %0d fields", n);
    $fclose(fd);
  endtask

  task automatic read_slot_map();
    int fd, value;
    fd = $fopen("slotmap.txt", "r");
    if (fd == 0) $fatal(1, "cannot open slotmap.txt");
    while ($fscanf(fd, "%d\n", value) == 1) slot_map.push_back(value);
    $fclose(fd);
    if (slot_map.size() != slots)
      $fatal(1, "slotmap.txt has %0d entries, not %0d", slot_map.size(), slots);
  endtask

  task automatic read_ts(input string path, inout expected_t packets[$], input int count);
    int fd, n;
    logic [7:0] data;
    logic [3:0] user, last;
    expected_t p;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    for (int k = 0; k < count * PACKET_BYTES; k++) begin
      n = $fscanf(fd, "%h %h %h\n", data, user, last);
      if (n != 3) $fatal(1, "%s: line %0d unreadable", path, k + 1);
      if (last != ((k % PACKET_BYTES) == PACKET_BYTES - 1))
        $fatal(1, "%s: tlast at line %0d", path, k + 1);
      p.data[k%PACKET_BYTES] = data;
      p.user = 3'(user);
      if (k % PACKET_BYTES == PACKET_BYTES - 1) packets.push_back(p);
    end
    $fclose(fd);
  endtask

  task automatic read_readback();
    int fd;
    logic [15:0] window, index;
    logic [31:0] data;
    fd = $fopen("readback.txt", "r");
    if (fd == 0) $fatal(1, "cannot open readback.txt");
    while ($fscanf(
        fd, "%h %h %h\n", window, index, data
    ) == 3) begin
      readback_window.push_back(window);
      readback_index.push_back(index);
      readback_data.push_back(data);
    end
    $fclose(fd);
  endtask

  // firmware steps

  task automatic reset_block(input int clocks);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (clocks) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic load_tables(output int refused);
    int fd, n, lines;
    logic [15:0] addr;
    logic [31:0] data;
    bit err;
    longint start;
    start = cycle;
    refused = 0;
    lines = 0;
    fd = $fopen("tables.apb", "r");
    if (fd == 0) $fatal(1, "cannot open tables.apb");
    while ($fscanf(
        fd, "%h %h\n", addr, data
    ) == 2) begin
      apb.write(addr, data, err);
      lines++;
      if (err) begin
        refused++;
        if (!SMALL_BUILD)
          $fatal(1, "table load: write 0x%08h to 0x%04h refused (line %0d)", data, addr, lines);
      end
    end
    $fclose(fd);
    if (lines < 1000) $fatal(1, "table load: only %0d writes", lines);
    $display("table load: %0d writes in %0d clocks, %0d refused, longest wait %0d", lines,
             cycle - start, refused, apb.longest_wait);
  endtask

  task automatic table_read(input logic [15:0] window, input logic [15:0] index,
                            output logic [31:0] data, output bit err);
    apb.write_ok(window, 32'(index));
    apb.read(window + 16'h4, data, err);
  endtask

  task automatic check_readback(input int step);
    logic [31:0] data, again;
    bit err;
    int checked, wrong;
    checked = 0;
    wrong   = 0;
    for (int k = 0; k < readback_data.size(); k += step) begin
      table_read(readback_window[k], readback_index[k], data, err);
      if (err)
        $fatal(
            1, "readback: table 0x%04h index %0d refused", readback_window[k], readback_index[k]
        );
      if (data != readback_data[k]) begin
        table_read(readback_window[k], readback_index[k], again, err);
        $display("readback: table 0x%04h index %0d reads 0x%08h then 0x%08h, loaded 0x%08h",
                 readback_window[k], readback_index[k], data, again, readback_data[k]);
        wrong++;
      end
      checked++;
    end
    // listed here and failed at the end of the test
    deferred += wrong;
    $display("readback: %0d of %0d table entries equal to the load file", checked - wrong, checked);
  endtask

  function automatic logic [31:0] layer_a_word();
    // QPSK, case rate, interleaving 0, all segments of the build
    logic [31:0] word;
    if (path_word != 0) return path_word;
    word = 32'h1;
    if (test_name == "main_qpsk23_offsets") word[6:4] = 3'd1;
    word[15:12] = 4'(SEGMENTS);
    void'($value$plusargs("layer_a=%h", word));
    return word;
  endfunction

  function automatic logic [31:0] force_word(input bit frame, input int symbol);
    logic [31:0] word;
    word = '0;
    word[FORCE_MODE_EN] = 1'b1;
    word[FORCE_GI_EN] = 1'b1;
    word[FORCE_PARAMS_EN] = !hier_tmcc_params;
    word[FORCE_MODE_LSB+:2] = 2'(case_mode - 1);
    word[FORCE_GI_LSB+:2] = 2'(case_gi);
    word[FORCE_FRAME_EN] = frame;
    word[FORCE_FRAME_SYMBOL_LSB+:8] = 8'(symbol);
    word[FORCE_PARTIAL_FLAG] = hier_partial || partial_rx;
    word[FORCE_PARTIAL_RX] = partial_rx;
    return word;
  endfunction

  function automatic int symbol_now();
    return first_symbol + player.played / symbol_samples;
  endfunction

  // forces and release; the commit in the same write starts decoding
  task automatic configure_and_release(input int ts_delay);
    apb.write_ok(ADDR_FORCE_LAYER_A, layer_a_word());
    apb.write_ok(ADDR_FORCE_LAYER_A + 16'h4, UNUSED_LAYER);
    apb.write_ok(ADDR_FORCE_LAYER_A + 16'h8, UNUSED_LAYER);
    apb.write_ok(ADDR_FORCE_CTRL, force_word(1'b0, 0));
    apb.write_ok(ADDR_TS_START_DELAY, 32'(ts_delay));
    ts_delay_set = ts_delay;
    apb.write_ok(ADDR_CTRL, 32'h2);
    $display("released at symbol %0d, cycle %0d", symbol_now(), cycle);
  endtask

  logic [31:0] last_status = 32'hFFFF_FFFF;

  task automatic poll_status(output logic [31:0] status);
    apb.read_ok(ADDR_STATUS, status);
    if (status != last_status) begin
      $display(
          "status 0x%03h at symbol %0d (+%0d samples), cycle %0d: gi %0d offset %0d sp %0d frame %0d running %0d",
          status, symbol_now(), player.played % symbol_samples, cycle, status[0], status[1],
          status[2], status[3], status[8]);
      last_status = status;
    end
  endtask

  task automatic wait_locks(input int max_symbols);
    logic [31:0] status;
    int limit;
    limit = symbol_now() + max_symbols;
    do begin
      repeat (1000) @(negedge clk);
      poll_status(status);
      if (symbol_now() > limit)
        $fatal(1, "no GI and offset lock within %0d symbols (STATUS 0x%08h)", max_symbols, status);
    end while (!(status[STATUS_GI_LOCK] && status[STATUS_OFFSET_LOCK]));
  endtask

  // frame timing commit in the middle of a symbol's useful part, so that
  // symbol is the next one zk_pilot starts
  task automatic commit_frame(input bit true_index);
    int position, symbol, index;
    int guard;
    guard = symbol_samples / 9;
    do begin
      @(negedge clk);
      position = player.played % symbol_samples;
    end while (!(position > guard + (symbol_samples - guard) / 4 &&
                 position < guard + (symbol_samples - guard) / 2));
    symbol = symbol_now();
    index  = true_index ? symbol % FRAME_SYMBOLS : 200 + symbol % 4;
    apb.write_ok(ADDR_FORCE_CTRL, force_word(1'b1, index));
    apb.write_ok(ADDR_CTRL, 32'h2);
    $display("frame timing committed in symbol %0d as index %0d", symbol, index);
  endtask

  task automatic bring_up(input bit load, input bit true_index, input int ts_delay);
    int refused;
    reset_block(10);
    repeat (3) @(negedge clk);
    if (load) load_tables(refused);
    configure_and_release(ts_delay);
    if (!player.running) player.start(spacing);
    wait_locks(lock_symbols);
    commit_frame(true_index);
  endtask

  task automatic wait_packets(input int count, input int max_symbols);
    int target, limit;
    logic [31:0] status;
    target = sink.packets + count;
    limit  = symbol_now() + max_symbols;
    while (sink.packets < target) begin
      repeat (2000) @(negedge clk);
      poll_status(status);
      if (symbol_now() > limit)
        $fatal(
            1,
            "only %0d of %0d packets within %0d symbols",
            sink.packets - target + count,
            count,
            max_symbols
        );
    end
  endtask

  task automatic wait_slots(input int count);
    repeat (count * SLOT_SAMPLES * spacing) @(negedge clk);
  endtask

  // a packet is on the port with this many bytes already transferred
  task automatic wait_mid_packet(input int low, input int high, input int user_low = -1);
    do
      @(negedge clk);
    while (!(sink.byte_index >= low && sink.byte_index <= high &&
             (user_low < 0 || sink.current.user[1:0] == 2'(user_low))));
  endtask

  // register map

  typedef struct {
    logic [15:0] addr;
    logic [31:0] value;
    logic [31:0] mask;
  } reg_t;

  reg_t reset_values[$];
  reg_t writable[$];

  function automatic reg_t r(input logic [15:0] addr, input logic [31:0] value,
                             input logic [31:0] mask);
    reg_t item;
    item.addr  = addr;
    item.value = value;
    item.mask  = mask;
    return item;
  endfunction

  task automatic build_register_lists();
    reset_values = {};
    reset_values.push_back(r(ADDR_ID, ID_VALUE, '1));
    reset_values.push_back(r(ADDR_CTRL, 32'h1, '1));
    reset_values.push_back(r(ADDR_STATUS, 32'h0000_00C0, '1));
    reset_values.push_back(r(ADDR_IRQ_STATUS, 32'h0, '1));
    reset_values.push_back(r(ADDR_IRQ_ENABLE, 32'h0, '1));
    reset_values.push_back(r(ADDR_SLOT_BANK, 32'h0, '1));
    reset_values.push_back(r(ADDR_FORCE_CTRL, 32'h0, '1));
    for (int l = 0; l < 3; l++)
      reset_values.push_back(r(ADDR_FORCE_LAYER_A + 16'(4 * l), 32'h0, '1));
    reset_values.push_back(r(ADDR_IMPULSE_THRESHOLD, 32'h80, '1));
    reset_values.push_back(r(ADDR_SYNC_TOLERANCE, 32'h2, '1));
    reset_values.push_back(r(ADDR_LOCK_HYSTERESIS, 32'h4444, '1));
    reset_values.push_back(r(ADDR_PATH_THRESHOLD, 32'h0CD5, '1));
    reset_values.push_back(r(ADDR_TS_START_DELAY, 32'h10, '1));
    // live words: sign extension and reserved bits only
    reset_values.push_back(r(ADDR_MER_A, 32'h0, 32'hFFFF_0000));
    reset_values.push_back(r(ADDR_MER_A + 16'h4, 32'h0, SMALL_BUILD ? 32'hFFFF_FFFF : 32'hFFFF_0000
                           ));
    reset_values.push_back(r(ADDR_MER_A + 16'h8, 32'h0, SMALL_BUILD ? 32'hFFFF_FFFF : 32'hFFFF_0000
                           ));
    reset_values.push_back(r(ADDR_TMCC_INFO, 32'h0, 32'hFFFF_0C80));
    reset_values.push_back(r(ADDR_TMCC_RAW_STATUS, 32'h0, '1));
    reset_values.push_back(r(ADDR_AC_STATUS, 32'h0, '1));
    for (int l = 0; l < 3; l++) begin
      reset_values.push_back(r(ADDR_TMCC_CURRENT_A + 16'(4 * l), 32'h0, 32'hFFFF_0C88));
      reset_values.push_back(r(ADDR_TMCC_NEXT_A + 16'(4 * l), 32'h0, 32'hFFFF_0C88));
    end
    for (int w = 0; w < 7; w++) reset_values.push_back(r(ADDR_TMCC_RAW_0 + 16'(4 * w), 32'h0, '1));
    for (int c = 0; c < 12; c++) reset_values.push_back(r(ADDR_COUNT_BASE + 16'(4 * c), 32'h0, '1));
    for (int w = 0; w < 10; w++) reset_values.push_back(r(ADDR_AC_BITS_0 + 16'(4 * w), 32'h0, '1));
    for (int t = 0; t < TABLES; t++)
      reset_values.push_back(r(ADDR_TABLE_BASE + 16'(16 * t), 32'h0, '1));

    // read and write fields; READY_0 of the active bank 0 ignores writes
    writable = {};
    writable.push_back(r(ADDR_IRQ_ENABLE, 32'h0, 32'h0000_0FFF));
    writable.push_back(r(ADDR_SLOT_BANK, 32'h0, 32'h0000_0320));
    writable.push_back(r(ADDR_FORCE_CTRL, 32'h0, 32'h0003_FFFF));
    for (int l = 0; l < 3; l++)
      writable.push_back(r(ADDR_FORCE_LAYER_A + 16'(4 * l), 32'h0, 32'h0000_F377));
    writable.push_back(r(ADDR_IMPULSE_THRESHOLD, 32'h80, 32'h0000_00FF));
    writable.push_back(r(ADDR_SYNC_TOLERANCE, 32'h2, 32'h0000_000F));
    writable.push_back(r(ADDR_LOCK_HYSTERESIS, 32'h4444, 32'h0000_FFFF));
    writable.push_back(r(ADDR_PATH_THRESHOLD, 32'h0CD5, 32'h0000_FFFF));
    writable.push_back(r(ADDR_TS_START_DELAY, 32'h10, 32'h0000_00FF));
    for (int t = 0; t < TABLES; t++)
      writable.push_back(r(ADDR_TABLE_BASE + 16'(16 * t), 32'h0, 32'h0000_FFFF));
  endtask

  task automatic check_reset_values(input string when);
    int wrong;
    wrong = 0;
    foreach (reset_values[k]) begin
      logic [31:0] data;
      apb.read_ok(reset_values[k].addr, data);
      if ((data & reset_values[k].mask) != (reset_values[k].value & reset_values[k].mask)) begin
        $display("%s: 0x%04h reads 0x%08h, expected 0x%08h under mask 0x%08h", when,
                 reset_values[k].addr, data, reset_values[k].value, reset_values[k].mask);
        wrong++;
      end
    end
    // reported again at the end, so the rest of the test still runs
    deferred += wrong;
    // CFO and SFO are sign-extended from 24 bits
    for (int k = 0; k < 2; k++) begin
      logic [31:0] data;
      apb.read_ok(ADDR_CFO + 16'(4 * k), data);
      if (data[31:24] != {8{data[23]}})
        $fatal(1, "0x%04h reads 0x%08h, not sign-extended", ADDR_CFO + 4 * k, data);
    end
    $display("%s: %0d reset values checked", when, reset_values.size());
  endtask

  task automatic check_writable();
    logic [31:0] value, data, old;
    foreach (writable[k]) begin
      reg_t item;
      item = writable[k];
      apb.write_ok(item.addr, 32'hFFFF_FFFF);
      apb.expect_read(item.addr, item.mask);
      apb.write_ok(item.addr, 32'h0);
      apb.expect_read(item.addr, 32'h0);
      repeat (4) begin
        value = $urandom;
        apb.write_ok(item.addr, value);
        apb.expect_read(item.addr, value & item.mask);
      end
      // byte lanes
      apb.read_ok(item.addr, old);
      for (int lane = 0; lane < 4; lane++) begin
        logic [3:0] strb;
        logic [31:0] lanes;
        bit err;
        strb  = 4'(1 << lane) | 4'($urandom_range(15) & ~(1 << lane) & 4'h5);
        value = $urandom;
        apb.xfer(1'b1, item.addr, value, strb, data, err);
        if (err) $fatal(1, "strobed write to 0x%04h answered with PSLVERR", item.addr);
        lanes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
        old   = ((value & lanes) | (old & ~lanes)) & item.mask;
        apb.expect_read(item.addr, old);
      end
      // no lanes, no effect
      begin
        bit err;
        apb.xfer(1'b1, item.addr, ~old, 4'h0, data, err);
        if (err) $fatal(1, "write without strobes to 0x%04h answered with PSLVERR", item.addr);
        apb.expect_read(item.addr, old);
      end
      // the low address bits are ignored
      apb.write_ok(item.addr | 16'h3, item.value);
      apb.expect_read(item.addr | 16'h2, item.value & item.mask);
    end
    $display("%0d writable registers checked", writable.size());
  endtask

  task automatic check_read_only();
    logic [31:0] prior, later;
    logic [15:0] addrs[$];
    addrs = '{
        ADDR_ID,
        ADDR_STATUS,
        ADDR_CFO,
        ADDR_SFO,
        ADDR_MER_A,
        ADDR_TMCC_INFO,
        ADDR_TMCC_CURRENT_A,
        ADDR_TMCC_NEXT_A,
        ADDR_TMCC_RAW_0,
        ADDR_AC_BITS_0
    };
    foreach (addrs[k]) begin
      apb.read_ok(addrs[k], prior);
      apb.write_ok(addrs[k], ~prior);
      apb.read_ok(addrs[k], later);
      if (addrs[k] != ADDR_CFO && addrs[k] != ADDR_SFO && addrs[k] != ADDR_MER_A && later != prior)
        $fatal(1, "read-only 0x%04h changed from 0x%08h to 0x%08h", addrs[k], prior, later);
    end
    // W1C registers with nothing set, counters cleared by any write
    apb.write_ok(ADDR_IRQ_STATUS, 32'hFFFF_FFFF);
    apb.expect_read(ADDR_IRQ_STATUS, 32'h0);
    apb.write_ok(ADDR_TMCC_RAW_STATUS, 32'hFFFF_FFFF);
    apb.expect_read(ADDR_TMCC_RAW_STATUS, 32'h0);
    apb.write_ok(ADDR_AC_STATUS, 32'hFFFF_FFFF);
    apb.expect_read(ADDR_AC_STATUS, 32'h0);
    for (int c = 0; c < 12; c++) begin
      apb.write_ok(ADDR_COUNT_BASE + 16'(4 * c), 32'h1234_5678);
      apb.expect_read(ADDR_COUNT_BASE + 16'(4 * c), 32'h0);
    end
    // CTRL: COMMIT reads 0, reserved bits read 0
    apb.write_ok(ADDR_CTRL, 32'hFFFF_FFFD);
    apb.expect_read(ADDR_CTRL, 32'h1);
    $display("read-only, W1C and counter writes checked");
  endtask

  task automatic check_unmapped();
    logic [15:0] addrs [$];
    logic [31:0] prior;
    addrs = '{
        16'h0018,
        16'h001C,
        16'h0024,
        16'h0028,
        16'h002C,
        16'h003C,
        16'h0054,
        16'h0058,
        16'h005C,
        16'h0068,
        16'h006C,
        16'h007C,
        16'h008C,
        16'h009C,
        16'h00AC,
        16'h00B0,
        16'h00BC,
        16'h00DC,
        16'h00F0,
        16'h00FC,
        16'h0130,
        16'h0140,
        16'h017C,
        16'h01A8,
        16'h01FC,
        16'h0208,
        16'h020C,
        16'h0218,
        16'h021C,
        16'h0288,
        16'h028C,
        16'h0290,
        16'h02A4,
        16'h0300,
        16'h0400,
        16'h0800,
        16'h1000,
        16'h1004,
        16'h4000,
        16'h8000,
        16'h8004,
        16'hFFFC
    };
    apb.read_ok(ADDR_IMPULSE_THRESHOLD, prior);
    foreach (addrs[k]) begin
      apb.expect_error(1'b0, addrs[k], 32'h0);
      apb.expect_error(1'b1, addrs[k], 32'hFFFF_FFFF);
      apb.expect_error(1'b1, addrs[k] | 16'h1, 32'h0000_0000);
    end
    // writes to unmapped words aliasing no register
    apb.expect_read(ADDR_IMPULSE_THRESHOLD, prior);
    apb.expect_read(ADDR_CTRL, 32'h1);
    apb.expect_read(ADDR_IRQ_ENABLE, 32'h0);
    $display("%0d unmapped addresses answered with PSLVERR", addrs.size());
  endtask

  task automatic check_table_window_rules();
    logic [31:0] data;
    bit err;
    // a data access moves the index, error or not
    apb.write_ok(WINDOW_ED_SEED, 32'h0);
    apb.write_ok(WINDOW_ED_SEED + 16'h4, 32'h0000_4A80);
    apb.expect_read(WINDOW_ED_SEED, 32'h1);
    apb.expect_error(1'b0, WINDOW_ED_SEED + 16'h4, 32'h0);
    apb.expect_read(WINDOW_ED_SEED, 32'h2);
    apb.write_ok(WINDOW_ED_SEED, 32'h0);
    table_read(WINDOW_ED_SEED, 16'h0, data, err);
    if (err || data != 32'h4A80)
      $fatal(1, "ED_SEED reads 0x%08h (error %0d), written 0x4A80", data, err);
    // strobes other than all four refuse a data write
    apb.write_ok(WINDOW_ED_SEED, 32'h0);
    apb.expect_error(1'b1, WINDOW_ED_SEED + 16'h4, 32'h0000_1234, 4'h3);
    apb.expect_read(WINDOW_ED_SEED, 32'h1);
    apb.write_ok(WINDOW_ED_SEED, 32'h0);
    table_read(WINDOW_ED_SEED, 16'h0, data, err);
    if (err || data != 32'h4A80) $fatal(1, "ED_SEED changed by a refused write: 0x%08h", data);
    // bits above the entry are ignored
    apb.write_ok(WINDOW_ED_SEED, 32'h0);
    apb.write_ok(WINDOW_ED_SEED + 16'h4, 32'hFFFF_CA80);
    table_read(WINDOW_ED_SEED, 16'h0, data, err);
    if (err || data != 32'h4A80)
      $fatal(1, "ED_SEED reads 0x%08h after a write with high bits", data);
    // an index past the slot map
    apb.write_ok(WINDOW_SLOT_MAP, 32'd16384);
    apb.expect_error(1'b1, WINDOW_SLOT_MAP + 16'h4, 32'h3);
    apb.write_ok(WINDOW_SLOT_MAP, 32'hFFFF);
    apb.expect_error(1'b0, WINDOW_SLOT_MAP + 16'h4, 32'h0);
    apb.expect_read(WINDOW_SLOT_MAP, 32'h0);
    $display("table window rules checked");
  endtask

  // tests

  task automatic test_apb_regs();
    logic [31:0] data;
    bit err;
    build_register_lists();

    // a transfer held through the reset is served once it ends
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    fork
      apb.read(ADDR_CTRL, data, err);
      begin
        repeat (8) @(negedge clk);
        rst_n = 1'b1;
      end
    join
    if (err || data != 32'h1)
      $fatal(1, "transfer held through reset read 0x%08h (error %0d)", data, err);

    check_reset_values("after reset");
    check_writable();
    check_read_only();
    check_unmapped();
    check_table_window_rules();

    // i_rst_n with registers changed, then a read in its first cycle
    apb.write_ok(ADDR_TS_START_DELAY, 32'h33);
    apb.write_ok(ADDR_IRQ_ENABLE, 32'hFFF);
    apb.write_ok(ADDR_TABLE_BASE + 16'h10, 32'h1234);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    apb.expect_read(ADDR_TS_START_DELAY, 32'h10);
    apb.expect_read(ADDR_IRQ_ENABLE, 32'h0);
    apb.expect_read(ADDR_TABLE_BASE + 16'h10, 32'h0);
    check_reset_values("after the second reset");

    // DP_RESET keeps the registers; STATUS follows in the first cycle
    apb.write_ok(ADDR_TS_START_DELAY, 32'h21);
    apb.write_ok(ADDR_IRQ_ENABLE, 32'hFFF);
    apb.write_ok(ADDR_SLOT_BANK, 32'h320);
    apb.write_ok(ADDR_TABLE_BASE + 16'h30, 32'h77);
    apb.write_ok(ADDR_CTRL, 32'h0);
    apb.expect_read(ADDR_STATUS, 32'h100, 32'h100);
    apb.expect_read(ADDR_CTRL, 32'h0);
    if (irq) $fatal(1, "o_irq high with no status bit set");
    repeat (50) @(negedge clk);
    apb.write_ok(ADDR_CTRL, 32'h1);
    apb.expect_read(ADDR_STATUS, 32'h0, 32'h10F);
    apb.expect_read(ADDR_TS_START_DELAY, 32'h21);
    apb.expect_read(ADDR_IRQ_ENABLE, 32'hFFF);
    apb.expect_read(ADDR_SLOT_BANK, 32'h320);
    apb.expect_read(ADDR_TABLE_BASE + 16'h30, 32'h77);
    apb.expect_read(ADDR_IRQ_STATUS, 32'h0);
    if (irq) $fatal(1, "o_irq high with no status bit set");
    $display("APB transfers %0d, PSLVERR %0d", apb.transfers, apb.errors);
  endtask

  task automatic test_apb_irq();
    logic [31:0] status;
    bit err;
    logic [31:0] data;
    int commit_symbol, boundary;
    bring_up(1'b1, 1'b1, 16);

    // the commit with the release was a parameter switch
    apb.read_ok(ADDR_IRQ_STATUS, status);
    $display("IRQ_STATUS 0x%03h after lock", status);
    if (!status[IRQ_PARAM_SWITCH]) $fatal(1, "no PARAM_SWITCH after the releasing commit");
    if (irq) $fatal(1, "o_irq high with IRQ_ENABLE 0");

    // enable: o_irq rises at the edge completing the write
    apb.write_ok(ADDR_IRQ_ENABLE, 32'(1 << IRQ_PARAM_SWITCH));
    if (!irq) $fatal(1, "o_irq low in the cycle after enabling a set status bit");
    // a zero, or a one in an unstrobed lane, clears nothing
    apb.write_ok(ADDR_IRQ_STATUS, 32'h0);
    apb.xfer(1'b1, ADDR_IRQ_STATUS, 32'(1 << IRQ_PARAM_SWITCH), 4'hE, data, err);
    apb.expect_read(ADDR_IRQ_STATUS, 32'(1 << IRQ_PARAM_SWITCH), 32'(1 << IRQ_PARAM_SWITCH));
    if (!irq) $fatal(1, "o_irq fell without a clearing write");
    apb.write_ok(ADDR_IRQ_STATUS, 32'(1 << IRQ_PARAM_SWITCH));
    if (irq) $fatal(1, "o_irq high in the cycle after the clearing write");
    apb.expect_read(ADDR_IRQ_STATUS, 32'h0, 32'(1 << IRQ_PARAM_SWITCH));
    // a commit while the frame timing is valid switches at the next boundary
    apb.write_ok(ADDR_IRQ_ENABLE, 32'hFFF);
    apb.write_ok(ADDR_IRQ_STATUS, 32'hFFF);
    commit_frame(1'b1);
    commit_symbol = symbol_now();
    boundary = (commit_symbol / FRAME_SYMBOLS + 1) * FRAME_SYMBOLS;
    do begin
      repeat (1000) @(negedge clk);
      apb.read_ok(ADDR_IRQ_STATUS, status);
      if (status[IRQ_PARAM_SWITCH] && symbol_now() < boundary - 1)
        $fatal(
            1,
            "PARAM_SWITCH at symbol %0d for a commit in symbol %0d, before the boundary at %0d",
            symbol_now(),
            commit_symbol,
            boundary
        );
      if (symbol_now() > boundary + 3)
        $fatal(1, "no PARAM_SWITCH by symbol %0d (IRQ_STATUS 0x%03h)", symbol_now(), status);
    end while (!status[IRQ_PARAM_SWITCH]);
    $display("PARAM_SWITCH at symbol %0d for the boundary at %0d, IRQ_STATUS 0x%03h", symbol_now(),
             boundary, status);
    if (!irq) $fatal(1, "o_irq low with PARAM_SWITCH set and enabled");
    apb.write_ok(ADDR_IRQ_ENABLE, 32'h0);
    if (irq) $fatal(1, "o_irq high in the cycle after disabling");

    // a datapath reset drops the locks without LOCK_LOST
    apb.write_ok(ADDR_IRQ_STATUS, 32'hFFF);
    apb.write_ok(ADDR_CTRL, 32'h1);
    apb.expect_read(ADDR_STATUS, 32'h0, 32'h100);
    apb.expect_read(ADDR_STATUS, 32'h0, 32'h10F);
    repeat (200) @(negedge clk);
    apb.read_ok(ADDR_IRQ_STATUS, status);
    if (status[IRQ_LOCK_LOST])
      $fatal(1, "LOCK_LOST raised by the datapath reset (IRQ_STATUS 0x%03h)", status);
    $display("no LOCK_LOST from the datapath reset, IRQ_STATUS 0x%03h", status);
  endtask

  task automatic test_tables();
    logic [31:0] prior, data;
    bit err;
    reset_block(10);
    repeat (3) @(negedge clk);
    begin
      int refused;
      load_tables(refused);
    end
    check_readback(1);

    // released: tables read by the running datapath refuse writes
    configure_and_release(2);
    player.start(spacing);
    table_read(WINDOW_PILOT_REF, 16'd100, prior, err);
    if (err) $fatal(1, "PILOT_REF read refused while running");
    apb.write_ok(WINDOW_PILOT_REF, 32'd100);
    apb.expect_error(1'b1, WINDOW_PILOT_REF + 16'h4, ~prior);
    apb.expect_read(WINDOW_PILOT_REF, 32'd101);
    table_read(WINDOW_PILOT_REF, 16'd100, data, err);
    if (err || data != prior)
      $fatal(1, "PILOT_REF changed by a refused write: 0x%08h, was 0x%08h", data, prior);
    apb.write_ok(WINDOW_TMCC_CODES, 32'd64);
    apb.expect_error(1'b1, WINDOW_TMCC_CODES + 16'h4, 32'h0);
    $display("PILOT_REF and TMCC_CODES writes refused while running");
    check_readback(4);

    wait_locks(40);
    commit_frame(1'b0);
    wait_packets(2, 40);

    // reads are served while running
    check_readback(4);

    // the mode in use and the active slot-map bank refuse writes
    for (int t = 0; t < 2; t++) begin
      logic [15:0] window;
      window = t == 0 ? WINDOW_TDI_DELAY : WINDOW_CARRIER_RAND;
      table_read(window, 16'd7, prior, err);
      apb.write_ok(window, 32'd7);
      apb.expect_error(1'b1, window + 16'h4, prior ^ 32'h1);
      table_read(window, 16'd7, data, err);
      if (err || data != prior) $fatal(1, "table 0x%04h mode 1 entry changed while in use", window);
    end
    table_read(WINDOW_SLOT_MAP, 16'd5, prior, err);
    apb.write_ok(WINDOW_SLOT_MAP, 32'd5);
    apb.expect_error(1'b1, WINDOW_SLOT_MAP + 16'h4, prior ^ 32'h1);
    table_read(WINDOW_SLOT_MAP, 16'd5, data, err);
    if (err || data != prior) $fatal(1, "active slot-map bank changed while running");
    // the inactive bank takes writes at any time
    for (int k = 0; k < 16; k++) begin
      apb.write_ok(WINDOW_SLOT_MAP, 32'(8192 + 100 * k));
      apb.write_ok(WINDOW_SLOT_MAP + 16'h4, 32'(k % 4) | 32'hFFFF_FFFC);
    end
    for (int k = 0; k < 16; k++) begin
      table_read(WINDOW_SLOT_MAP, 16'(8192 + 100 * k), data, err);
      if (err) $fatal(1, "inactive bank slot %0d read refused", 100 * k);
      if (data != 32'(k % 4)) begin
        $display("inactive bank slot %0d reads 0x%08h, written 0x%08h", 100 * k, data, k % 4);
        deferred++;
      end
    end
    $display("TDI_DELAY, CARRIER_RAND and active-bank writes refused, inactive bank written");
    wait_packets(2, 10);
  endtask

  // a mismatch is listed and fails the test at its end
  task automatic expect_read_deferred(input logic [15:0] addr, input logic [31:0] value,
                                      input logic [31:0] mask, input string when);
    logic [31:0] data;
    apb.read_ok(addr, data);
    if ((data & mask) != (value & mask)) begin
      $display("%s: 0x%04h reads 0x%08h, expected 0x%08h under mask 0x%08h", when, addr, data,
               value, mask);
      deferred++;
    end
  endtask

  task automatic full_reset_now();
    logic [31:0] data;
    rst_n = 1'b0;
    repeat (8 + $urandom_range(8)) @(negedge clk);
    // the first cycle after the reset carries a sample and a setup phase
    player.sync_to(0);
    rst_n = 1'b1;
    apb.read_ok(ADDR_ID, data);
    if (data != ID_VALUE) $fatal(1, "ID reads 0x%08h in the first access after reset", data);
    apb.expect_read(ADDR_CTRL, 32'h1);
    expect_read_deferred(ADDR_STATUS, 32'h0000_00C0, 32'hFFFF_FFFF, "after i_rst_n in mid-traffic");
    apb.expect_read(ADDR_TS_START_DELAY, 32'h10);
    apb.expect_read(ADDR_IRQ_ENABLE, 32'h0);
    apb.expect_read(ADDR_TABLE_BASE, 32'h0);
    $display("i_rst_n in mid-traffic at cycle %0d, first access returned reset values", cycle);
  endtask

  // locks fall one cycle after dp_rst_n, so they are read in a later access
  task automatic dp_reset_now();
    apb.write_ok(ADDR_CTRL, 32'h1);
    sink.idle_required = 1'b1;
    sink.idle_from = sink.cycle;
    apb.expect_read(ADDR_STATUS, 32'h0, 32'h100);
    apb.expect_read(ADDR_STATUS, 32'h0, 32'h10F);
    apb.expect_read(ADDR_TS_START_DELAY, 32'(ts_delay_set));
    apb.expect_read(ADDR_FORCE_LAYER_A, layer_a_word());
    $display("DP_RESET at cycle %0d, registers kept", cycle);
  endtask

  task automatic reset_mid_traffic(input bit full);
    // somewhere inside a packet, with the sink at random
    wait_mid_packet(20, 160);
    repeat ($urandom_range(40)) @(negedge clk);
    if (full) full_reset_now();
    else dp_reset_now();
  endtask

  // release in step with the samples: a sample, a setup phase and a refused
  // table write in the first cycle after DP_RESET ends
  task automatic release_in_step();
    apb.write_ok(ADDR_FORCE_CTRL, force_word(1'b0, 0));
    player.sync_to(2);
    apb.write_ok(ADDR_CTRL, 32'h2);
    apb.expect_read(ADDR_STATUS, 32'h100, 32'h100);
    sink.idle_required = 1'b0;
    apb.write_ok(WINDOW_PILOT_REF, 32'd3);
    apb.expect_error(1'b1, WINDOW_PILOT_REF + 16'h4, 32'h0);
    $display("DP_RESET cleared at cycle %0d, STATUS.DP_RUNNING in the first access", cycle);
  endtask

  task automatic test_rst_traffic();
    sink.ready_percent = 60;
    slot_check = 1'b1;
    bring_up(1'b1, 1'b0, 2);
    wait_packets(3, 40);
    reset_mid_traffic(1'b1);
    scoreboard_restart();
    check_readback(8);
    if (ts_tvalid) $fatal(1, "TS port busy after the reset");
    configure_and_release(2);
    wait_locks(40);
    commit_frame(1'b0);
    wait_packets(3, 40);
    check_caught_up("after the reset");
  endtask

  task automatic test_dp_reset_traffic();
    sink.ready_percent = 60;
    slot_check = 1'b1;
    bring_up(1'b1, 1'b0, 2);
    wait_packets(3, 40);
    reset_mid_traffic(1'b0);
    // the packet in flight completes, then the port stays idle
    repeat (3 * SLOT_SAMPLES * spacing) @(negedge clk);
    if (sink.byte_index != 0) $fatal(1, "packet in flight not completed under DP_RESET");
    scoreboard_restart();
    release_in_step();
    wait_locks(40);
    commit_frame(1'b0);
    wait_packets(3, 40);
    check_caught_up("after DP_RESET");
  endtask

  task automatic test_dp_reset_ts_stall();
    slot_check = 1'b1;
    sink.ready_percent = 100;
    bring_up(1'b1, 1'b0, 2);
    wait_packets(2, 40);
    for (int round = 0; round < 2; round++) begin
      int prior, stalled_at;
      // round 0 on a null slot, round 1 on whatever comes next
      wait_mid_packet(10, 150, round == 0 ? 3 : -1);
      sink.stall = 1'b1;
      repeat (30) @(negedge clk);
      stalled_at = sink.byte_index;
      if (!ts_tvalid) $fatal(1, "stall began between packets");
      prior = sink.packets;
      $display("round %0d: sink stalled at byte %0d of a packet with tuser %0d", round, stalled_at,
               sink.current.user);
      dp_reset_now();
      repeat (500) @(negedge clk);
      if (!ts_tvalid) $fatal(1, "o_ts_tvalid fell during the stall under DP_RESET");
      sink.ready_percent = 40;
      sink.stall = 1'b0;
      repeat (3 * SLOT_SAMPLES * spacing) @(negedge clk);
      if (sink.packets != prior + 1 || sink.byte_index != 0)
        $fatal(
            1,
            "round %0d: %0d packets completed after DP_RESET, byte %0d on the port",
            round,
            sink.packets - prior,
            sink.byte_index
        );
      $display("round %0d: the packet in flight completed (%0d bytes after the reset), port idle",
               round, PACKET_BYTES - stalled_at);
      scoreboard_restart();
      release_in_step();
      wait_locks(40);
      commit_frame(1'b0);
      wait_packets(2, 40);
      sink.ready_percent = 100;
    end
  endtask

  // the same on a decoded packet, whose bytes the model knows
  task automatic test_dp_reset_ts_stall_decoded();
    int prior_packets, prior_matched, limit;
    logic [31:0] status;
    slot_check = 1'b1;
    sink.ready_percent = 100;
    bring_up(1'b1, 1'b1, 16);
    limit = first_symbol + sample_count / symbol_samples - 1;
    while (count_data == 0) begin
      repeat (20000) @(negedge clk);
      poll_status(status);
      if (symbol_now() >= limit) $fatal(1, "no decoded packet by symbol %0d", symbol_now());
    end
    wait_mid_packet(10, 150, 0);
    sink.stall = 1'b1;
    repeat (30) @(negedge clk);
    if (sink.current.user != 3'd0) $fatal(1, "stall landed on tuser %0d", sink.current.user);
    $display("sink stalled at byte %0d of a decoded packet in symbol %0d", sink.byte_index,
             symbol_now());
    prior_packets = sink.packets;
    prior_matched = matched_known;
    dp_reset_now();
    repeat (500) @(negedge clk);
    if (!ts_tvalid) $fatal(1, "o_ts_tvalid fell during the stall under DP_RESET");
    sink.ready_percent = 40;
    sink.stall = 1'b0;
    repeat (3 * SLOT_SAMPLES * spacing) @(negedge clk);
    if (sink.packets != prior_packets + 1 || sink.byte_index != 0)
      $fatal(
          1,
          "%0d packets completed after DP_RESET, byte %0d on the port",
          sink.packets - prior_packets,
          sink.byte_index
      );
    if (matched_known != prior_matched + 1)
      $fatal(1, "the decoded packet in flight under DP_RESET is no transmitted packet");
    $display(
        "decoded packet in flight under DP_RESET completed with its transmitted bytes, port idle");
  endtask

  task automatic test_ts_backpressure();
    slot_check = 1'b1;
    sink.ready_percent = 100;
    bring_up(1'b1, 1'b0, 2);
    wait_packets(2, 40);
    check_caught_up("ready");
    sink.ready_percent = 30;
    wait_slots(8);
    check_caught_up("ready 30%");
    sink.stall = 1'b1;
    wait_slots(4);
    sink.stall = 1'b0;
    sink.ready_percent = 100;
    // back to back until the timer is caught
    repeat (6 * 200) @(negedge clk);
    check_caught_up("after a four-slot stall");
    sink.ready_percent = 5;
    wait_slots(6);
    sink.ready_percent = 50;
    wait_slots(4);
    check_caught_up("after ready 5%");
  endtask

  `include "dv/tb/zk_demod/zk_demod_mod_tests.svh"

  // what the registers show of the chain, for a failure report
  task automatic chain_summary(input string when);
    logic [31:0] data;
    $display(
        "%s, symbol %0d: %0d packets out (%0d data, %0d errored, %0d nulls, %0d late nulls), %0d equal to a transmitted packet",
        when, symbol_now(), sink.packets, count_data, count_error, count_null, count_late,
        matched_known);
    apb.read_ok(ADDR_STATUS, data);
    $write("  STATUS 0x%03h", data);
    apb.read_ok(ADDR_IRQ_STATUS, data);
    $write(" IRQ_STATUS 0x%03h", data);
    apb.read_ok(ADDR_MER_A, data);
    $write(" MER_A 0x%04h", data);
    apb.read_ok(ADDR_CFO, data);
    $write(" CFO 0x%08h", data);
    apb.read_ok(ADDR_SFO, data);
    $write(" SFO 0x%08h", data);
    apb.read_ok(ADDR_TMCC_INFO, data);
    $write(" TMCC_INFO 0x%04h", data);
    apb.read_ok(ADDR_TMCC_CURRENT_A, data);
    $display(" TMCC_CURRENT_A 0x%04h", data);
    $write("  layer A counters (corrected, uncorrectable, dropped, late):");
    for (int c = 0; c < 4; c++) begin
      apb.read_ok(ADDR_COUNT_BASE + 16'(4 * c), data);
      $write(" %0d", data);
    end
    $display("");
  endtask

  task automatic test_main();
    logic [31:0] status;
    int limit, next_summary;
    slot_check = 1'b1;
    content_check = 1'b1;
    if (expected.size() == 0) $fatal(1, "no expected packets for %s", test_name);
    sink.ready_percent = 80;
    if (acquire) acquire_up();
    else bring_up(1'b1, 1'b1, 16);
    limit = first_symbol + int'((budget - 200000) / (longint'(symbol_samples) * spacing));
    if (limit > first_symbol + sample_count / symbol_samples - 1)
      limit = first_symbol + sample_count / symbol_samples - 1;
    next_summary = symbol_now() + 8;
    while (!compare_done) begin
      repeat (20000) @(negedge clk);
      poll_status(status);
      if (symbol_now() >= next_summary) begin
        chain_summary("progress");
        next_summary += 8;
      end
      if (symbol_now() >= limit) begin
        chain_summary("at the last symbol of the run");
        $fatal(1, "the compared packets did not come out (%0d compared)", compared);
      end
    end
    chain_summary("compared packets out");
    check_caught_up("end of the compared packets");
    if (compare_any && !acquire) begin
      int prior;
      // DP_RESET with the sink stalled inside a decoded packet: the scoreboard
      // goes on comparing, so the packet must finish with its real bytes
      compare_done  = 1'b0;
      // packets that left since the comparison ended are not compared
      compared      = int'(out_index - aligned_at);
      compare_limit = compared + slots;
      wait_mid_packet(10, 150, 0);
      sink.stall = 1'b1;
      repeat (30) @(negedge clk);
      if (sink.current.user != 3'd0) $fatal(1, "stall landed on tuser %0d", sink.current.user);
      prior = compared;
      dp_reset_now();
      repeat (500) @(negedge clk);
      sink.ready_percent = 40;
      sink.stall = 1'b0;
      repeat (3 * SLOT_SAMPLES * spacing) @(negedge clk);
      if (sink.byte_index != 0) $fatal(1, "decoded packet in flight not completed under DP_RESET");
      if (compared != prior + 1)
        $fatal(
            1, "%0d packets compared after DP_RESET, expected the one in flight", compared - prior
        );
      $display("decoded packet in flight under DP_RESET completed equal to the model");
    end
  endtask

  `include "zk_demod_boundary.svh"
  `include "zk_demod_topa_tests.svh"
  `include "tb_zk_demod_partial.svh"
  `include "zk_demod_power_tests.svh"
  `include "zk_demod_commit_tests.svh"
  `include "zk_demod_bank_tests.svh"

  // each test group runs from its own process, so that the simulator's C++ for
  // the test tasks is split across functions that compile in parallel
  typedef enum int {
    GROUP_NONE,
    GROUP_APB,
    GROUP_RESET,
    GROUP_MAIN,
    GROUP_TOPA,
    GROUP_PATH,
    GROUP_PARTIAL,
    GROUP_HIER,
    GROUP_POWER,
    GROUP_LEVEL,
    GROUP_COMMIT,
    GROUP_SMALL_ACQUIRE
  } test_group_t;

  test_group_t group = GROUP_NONE;
  bit          group_done = 1'b0;
  `include "zk_demod_level_tests.svh"
  `include "zk_demod_small_acquire_tests.svh"

  initial begin
    wait (group == GROUP_APB);
    case (test_name)
      "apb_regs", "small_apb_regs": test_apb_regs();
      "apb_irq": test_apb_irq();
      default: test_tables();
    endcase
    group_done = 1'b1;
  end

  initial begin
    wait (group == GROUP_RESET);
    case (test_name)
      "rst_traffic", "small_rst_traffic": begin
        test_rst_traffic();
        if (SMALL_BUILD) begin
          reset_mid_traffic(1'b0);
          repeat (2 * SLOT_SAMPLES * spacing) @(negedge clk);
          scoreboard_restart();
          release_in_step();
          wait_locks(40);
          commit_frame(1'b0);
          wait_packets(3, 40);
        end
      end
      "dp_reset_traffic": test_dp_reset_traffic();
      "dp_reset_ts_stall": test_dp_reset_ts_stall();
      "dp_reset_ts_stall_decoded": test_dp_reset_ts_stall_decoded();
      default: test_ts_backpressure();
    endcase
    group_done = 1'b1;
  end

  initial begin
    wait (group == GROUP_MAIN);
    test_main();
    group_done = 1'b1;
  end

  initial begin
    wait (group == GROUP_TOPA);
    topa_test(test_name);
    group_done = 1'b1;
  end

  initial begin
    wait (group == GROUP_PATH);
    test_path();
    group_done = 1'b1;
  end

  initial begin
    wait (group == GROUP_PARTIAL);
    if (test_name == "small_acquire_mode1") test_partial_acquire();
    else test_partial_main();
    group_done = 1'b1;
  end

  initial begin
    wait (group == GROUP_HIER);
    test_hier();
    group_done = 1'b1;
  end

  initial begin
    wait (group == GROUP_POWER);
    test_power();
    group_done = 1'b1;
  end

  initial begin
    wait (group == GROUP_COMMIT);
    case (test_name)
      "commit_under_reset", "small_commit_under_reset": test_commit_under_reset();
      "commit_under_reset_frame": test_commit_under_reset_frame();
      "small_bank_first_switch": test_bank_first_switch(1'b1);
      "small_bank_countdown_restart": test_bank_countdown_restart();
      default: test_bank_first_switch(1'b0);
    endcase
    group_done = 1'b1;
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test");
    void'($value$plusargs("budget=%d", budget));
    void'($value$plusargs("spacing=%d", spacing));
    void'($value$plusargs("compare_packets=%d", compare_limit));
    void'($value$plusargs("known_first_frame=%d", known_first_frame));
    void'($value$plusargs("pacing_ppm=%d", pacing_ppm));
    compare_any = $test$plusargs("compare_any");
    read_stim();
    if (sample_count != 0) begin
      player.load("samples.txt");
      read_slot_map();
      read_readback();
      if (check_packets != 0) begin
        read_ts("check.ts", expected, check_packets);
        read_ts("known.ts", known, known_packets);
        first_expected_data = -1;
        foreach (expected[k])
        if (expected[k].user != 3'd3 && first_expected_data < 0) first_expected_data = k;
      end
    end
    $display("test %s on the %s build, %0d clocks per sample, budget %0d clocks", test_name,
             SMALL_BUILD ? "small" : "large", spacing, budget);

    case (test_name)
      "apb_regs", "small_apb_regs", "apb_irq", "tables": group = GROUP_APB;
      "rst_traffic", "small_rst_traffic", "dp_reset_traffic", "dp_reset_ts_stall",
          "dp_reset_ts_stall_decoded", "ts_backpressure":
      group = GROUP_RESET;
      "main_qpsk12", "main_qpsk23_offsets", "main_qpsk12_first", "main_16qam34", "main_64qam78",
          "acquire_dqpsk13", "acquire_dqpsk_a", "throughput_64qam78", "acquire_offset_m4":
      group = GROUP_MAIN;
      "boundary_qpsk12", "boundary_qpsk23_offsets", "boundary_mode2", "ts_stall_2ms",
          "ts_stall_drop", "rst_three_layers", "dp_reset_three_layers", "lock_loss", "overrun":
      group = GROUP_TOPA;
      "path_echo500", "path_handover", "path_echo813": group = GROUP_PATH;
      "small_main_mode1", "small_main_mode2", "small_main_mode3", "small_acquire_mode1":
      group = GROUP_PARTIAL;
      "power_partial": group = GROUP_POWER;
      "commit_under_reset", "small_commit_under_reset", "commit_under_reset_frame",
          "small_bank_first_switch", "small_bank_first_switch_unready",
          "small_bank_countdown_restart":
      group = GROUP_COMMIT;
      "lock_qpsk12_cn48", "mer_qpsk", "mer_16qam", "mer_64qam": group = GROUP_LEVEL;
      "small_acquire_drawn_mode1", "small_acquire_model_mode1", "small_acquire_drawn_mode2",
          "small_acquire_redrawn_mode2":
      group = GROUP_SMALL_ACQUIRE;
      default:
      if (test_name.substr(0, 4) == "hier_") group = GROUP_HIER;
      else $fatal(1, "unknown test %s", test_name);
    endcase
    if (test_mode) begin
      @(negedge clk);
      power_mark();
    end
    wait (group_done);
    mod_checks();
    if (test_mode) power_test_mode_check();

    repeat (10) @(negedge clk);
    while (sink.done.size() != 0) @(negedge clk);
    if (deferred != 0)
      $fatal(
          1, "%0d register or table values differed from the specification (listed above)", deferred
      );
    $display(
        "TS: %0d packets (%0d data, %0d errored, %0d nulls, %0d late nulls), %0d output restarts",
        sink.packets, count_data, count_error, count_null, count_late, restarts);
    $display("%0d clocks, %0d APB transfers", cycle, apb.transfers);
    $display("TEST PASSED");
    $finish;
  end

  // cover points, with the DP reset that i_rst_n itself gives left out
  logic dp_rst_source_n;
  assign dp_rst_source_n = dut.dp_rst_n || !rst_n;

  zk_reset_cover u_reset_cover (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_dp_rst_n(dp_rst_source_n),
      .i_traffic (bb_valid || apb.psel)
  );

endmodule
