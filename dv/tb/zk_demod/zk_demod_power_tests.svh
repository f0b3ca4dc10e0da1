  // power count: enabled flop-cycles and zk_tdi accesses per symbol

  `include "zk_demod_flops.svh"

  // edges of every gated clock, counted outside the RTL
  bind zk_cg zk_cg_count u_count (.i_clk(o_clk));

  localparam int POWER_HOLD_MAX = 2048;
  localparam int POWER_IDLE_CLOCKS = 20000;
  localparam int POWER_SETTLE_SYMBOLS = 4;
  localparam int POWER_WINDOW_SYMBOLS = 16;
  localparam real POWER_FLOP_LIMIT = 0.35;
  localparam real POWER_TDI_LIMIT = 0.10;

  longint power_mark_cycles[POWER_GATES];
  longint power_flops[POWER_GATES];
  longint power_mark_clock;
  logic [31:0] power_mark_tdi;
  longint power_mark_bytes;

  task automatic power_mark();
    power_gate_counts(power_mark_cycles, power_flops);
    power_mark_clock = cycle;
    power_mark_tdi   = dut.tdi_access_count;
    power_mark_bytes = transfers_packet;
  endtask

  // gated groups by their enabled clocks, the flops on i_clk by every clock
  task automatic power_since_mark(output longint flop_cycles, output longint clocks,
                                  output longint tdi_accesses, input bit report);
    longint now[POWER_GATES];
    longint flops[POWER_GATES];
    longint enabled;
    power_gate_counts(now, flops);
    clocks = cycle - power_mark_clock;
    flop_cycles = POWER_FLOPS_UNGATED * clocks;
    for (int g = 0; g < POWER_GATES; g++) begin
      enabled = now[g] - power_mark_cycles[g];
      if (enabled < 0 || enabled > clocks)
        $fatal(1, "power: gate %s counted %0d enabled clocks in %0d", power_gate_name(g), enabled,
               clocks);
      flop_cycles += enabled * flops[g];
      if (report && enabled != 0)
        $display("  %-60s %6d flops enabled %5.1f%% of clocks", power_gate_name(g), flops[g],
                 100.0 * real'(enabled) / real'(clocks));
    end
    tdi_accesses = longint'(dut.tdi_access_count - power_mark_tdi);
  endtask

  // no gate may run while nothing is received or decoded
  task automatic power_idle_check(input string state);
    longint now[POWER_GATES];
    longint flops[POWER_GATES];
    int running;
    repeat (POWER_HOLD_MAX + 100) @(negedge clk);
    power_mark();
    repeat (POWER_IDLE_CLOCKS) @(negedge clk);
    power_gate_counts(now, flops);
    running = 0;
    for (int g = 0; g < POWER_GATES; g++) begin
      if (now[g] != power_mark_cycles[g]) begin
        $display("power: %s: %s enabled %0d of %0d clocks", state, power_gate_name(g),
                 now[g] - power_mark_cycles[g], POWER_IDLE_CLOCKS);
        running++;
      end
    end
    if (running != 0) $fatal(1, "power: %0d clock gates run %s", running, state);
    $display("power: %s, no gate enabled in %0d clocks (%0d flops on i_clk stay clocked)", state,
             POWER_IDLE_CLOCKS, POWER_FLOPS_UNGATED);
  endtask

  // with i_test_mode high every gate passes every clock
  task automatic power_test_mode_check();
    longint now[POWER_GATES];
    longint flops[POWER_GATES];
    longint clocks;
    int closed;
    power_gate_counts(now, flops);
    clocks = cycle - power_mark_clock;
    closed = 0;
    for (int g = 0; g < POWER_GATES; g++) begin
      if (now[g] - power_mark_cycles[g] != clocks) begin
        $display("test mode: %s passed %0d of %0d clocks", power_gate_name(g),
                 now[g] - power_mark_cycles[g], clocks);
        closed++;
      end
    end
    if (closed != 0) $fatal(1, "test mode: %0d clock gates not open on every clock", closed);
    $display("test mode: all %0d clock gates open on each of %0d clocks", POWER_GATES, clocks);
  endtask

  // one case from its folder: forced mode, GI, parameters and frame timing
  task automatic power_bring_up(input string folder);
    int fd, n, first, partial, delay, lines;
    logic [31:0] words[3];
    logic [15:0] addr;
    logic [31:0] data;
    fd = $fopen({folder, "/power.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/power.txt", folder);
    n = $fscanf(fd, "%d %d %d %d %d %d %d %d %d", first, symbol_samples, case_mode, case_gi, partial,
                words[0], words[1], words[2], delay);
    $fclose(fd);
    if (n != 9) $fatal(1, "%s/power.txt: %0d fields", folder, n);
    first_symbol = first;
    partial_rx = partial[0];

    player.running = 1'b0;
    player.sample_i.delete();
    player.sample_q.delete();
    player.played = 0;
    player.first_cycle = -1;
    player.load({folder, "/samples.txt"});
    sink.ready_percent = 100;

    reset_block(10);
    scoreboard_restart();
    repeat (3) @(negedge clk);
    fd = $fopen({folder, "/tables.apb"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/tables.apb", folder);
    lines = 0;
    while ($fscanf(fd, "%h %h\n", addr, data) == 2) begin
      apb.write_ok(addr, data);
      lines++;
    end
    $fclose(fd);
    if (lines < 1000) $fatal(1, "%s/tables.apb: only %0d writes", folder, lines);
    for (int l = 0; l < 3; l++) apb.write_ok(ADDR_FORCE_LAYER_A + 16'(4 * l), words[l]);
    apb.write_ok(ADDR_FORCE_CTRL, force_word(1'b0, 0));
    apb.write_ok(ADDR_TS_START_DELAY, 32'(delay));
    ts_delay_set = delay;
    apb.write_ok(ADDR_CTRL, 32'h2);
    player.start(spacing);
    $display("%s: released at symbol %0d, layer words %04h %04h %04h, PARTIAL_RX %0d", folder,
             symbol_now(), words[0], words[1], words[2], partial);
    wait_locks(40);
    commit_frame(1'b1);
  endtask

  task automatic power_window(input string folder, input int start_symbol, output real flop_cycles,
                              output real tdi_accesses, output longint bytes);
    longint total, clocks, accesses;
    while (symbol_now() < start_symbol) @(negedge clk);
    power_mark();
    while (symbol_now() < start_symbol + POWER_WINDOW_SYMBOLS) @(negedge clk);
    $display("%s: gates enabled in symbols %0d to %0d:", folder, start_symbol,
             start_symbol + POWER_WINDOW_SYMBOLS - 1);
    power_since_mark(total, clocks, accesses, 1'b1);
    bytes = transfers_packet - power_mark_bytes;
    flop_cycles  = real'(total) / POWER_WINDOW_SYMBOLS;
    tdi_accesses = real'(accesses) / POWER_WINDOW_SYMBOLS;
    $display(
        "%s: %0.0f enabled flop-cycles and %0.1f zk_tdi accesses per symbol, %0d clocks, %0d bytes from zk_rs",
        folder, flop_cycles, tdi_accesses, clocks, bytes);
  endtask

  // flop-cycles of a window of whole symbols of steady decoding, from a few symbols
  // after packets leave zk_rs, whose byte deinterleaver takes 11 packets of the
  // layer to fill
  task automatic power_run(input string folder, output real flop_cycles);
    longint bytes;
    real tdi_accesses;
    power_bring_up(folder);
    bytes = transfers_packet;
    while (transfers_packet == bytes) begin
      logic [31:0] status;
      repeat (5000) @(negedge clk);
      poll_status(status);
      if (player.remaining() < (POWER_SETTLE_SYMBOLS + POWER_WINDOW_SYMBOLS + 2) * symbol_samples)
      begin
        show_transfers();
        $fatal(1, "%s: no packet left zk_rs by symbol %0d", folder, symbol_now());
      end
    end
    $display("%s: first packet bytes from zk_rs in symbol %0d", folder, symbol_now());
    power_window(folder, symbol_now() + POWER_SETTLE_SYMBOLS, flop_cycles, tdi_accesses, bytes);
    if (bytes < POWER_WINDOW_SYMBOLS)
      $fatal(1, "%s: %0d bytes left zk_rs in %0d symbols, decoding is not steady", folder, bytes,
             POWER_WINDOW_SYMBOLS);
  endtask

  // zk_tdi accesses of a window from the symbol after decoding starts; the delay
  // lines are read and written from their first symbol on, full or not
  task automatic power_tdi_run(input string folder, output real tdi_accesses);
    longint bytes;
    real flop_cycles;
    int start;
    power_bring_up(folder);
    start = ((symbol_now() + FRAME_SYMBOLS - 1) / FRAME_SYMBOLS) * FRAME_SYMBOLS + 1;
    if (player.remaining() < (start - symbol_now() + POWER_WINDOW_SYMBOLS + 1) * symbol_samples)
      $fatal(1, "%s: too few samples for a window from symbol %0d", folder, start);
    power_window(folder, start, flop_cycles, tdi_accesses, bytes);
  endtask

  task automatic test_power();
    real full_flops, full_tdi, partial_flops, partial_tdi;
    real flop_ratio, tdi_ratio;
    if (SMALL_BUILD) $fatal(1, "the power target is set on the large build");
    if (test_mode) $fatal(1, "the power count needs i_test_mode low");

    // idle states: after i_rst_n with DP_RESET set, and under and after DP_RESET with
    // the input stopped
    reset_block(10);
    power_idle_check("after i_rst_n, DP_RESET set");

    power_run("full", full_flops);
    power_run("partial", partial_flops);
    power_tdi_run("full_ti", full_tdi);
    power_tdi_run("partial_ti", partial_tdi);

    player.running = 1'b0;
    apb.write_ok(ADDR_CTRL, 32'h1);
    power_idle_check("under DP_RESET with the input stopped");
    apb.write_ok(ADDR_CTRL, 32'h0);
    power_idle_check("after DP_RESET with the input stopped");

    flop_ratio = partial_flops / full_flops;
    tdi_ratio  = partial_tdi / full_tdi;
    $display("power: partial reception over full decoding, flop-cycles %0.3f (limit %0.2f), zk_tdi accesses %0.3f (limit %0.2f)",
             flop_ratio, POWER_FLOP_LIMIT, tdi_ratio, POWER_TDI_LIMIT);
    if (full_tdi <= 0.0) $fatal(1, "power: no zk_tdi access in full decoding");
    if (flop_ratio > POWER_FLOP_LIMIT)
      $fatal(1, "power: partial reception takes %0.3f of the enabled flop-cycles of full decoding",
             flop_ratio);
    if (tdi_ratio > POWER_TDI_LIMIT)
      $fatal(1, "power: partial reception takes %0.3f of the zk_tdi accesses of full decoding",
             tdi_ratio);
  endtask
