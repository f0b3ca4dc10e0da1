  // leaving partial reception on a DQPSK center segment
  int  leave_lost_pruned = 0;
  int  leave_coherent = 1;
  int  leave_from = -1;
  int  leave_switch_symbol = -1;
  bit  leave_sp_held = 1'b0;

  // The run is that of test_hier_partial_leave with mode, GI, parameters and
  // frame timing forced, so STATUS.FRAME_LOCK stays low (FORCE_CTRL.FRAME_EN
  // skips the TMCC frame search) and A's frame index is the forced one. The
  // coherent layer is the last one, B beside A alone or C beside a DQPSK B,
  // whose segments fill the pruned range's margins so that no SP is received
  // in partial reception. That variant commits in symbol 202 or 203 of the
  // frame before the switch, the end of the window that doc/interface.rst
  // (Partial reception) allows. Pruning stops at the commit, the first whole
  // symbol has no usable predecessor, and the SP lock needs two agreeing
  // decisions after it (doc/pilot.rst, SP phase), so the lock is low at the
  // switch, when it becomes required, and the run fails if it is not.
  // Asserted on top of that test's checks:
  // * GI and offset lock at every poll, and pruning at every poll of partial
  //   reception from OFDM frame 1 on, because SP lock is not required while
  //   the only received segment is differential and only a required stage
  //   below lock lifts pruning (doc/acquisition.rst, Acquisition stages and
  //   Loss of lock)
  // * a LOCK_LOST in partial reception only with GI and offset lock high, a
  //   fall of the SP lock, which the interrupt reports (doc/interface.rst,
  //   IRQ_STATUS) and which restarts nothing (doc/acquisition.rst)
  // * SP_LOCK high from the coherent layer's first packet out of zk_rs to
  //   the end, which comes many symbols after the two agreeing decisions
  //   that set it (doc/pilot.rst, SP phase), and no LOCK_LOST once it is
  //   seen after the switch
  // * every compared packet of A equal across the switch, none lost, no A
  //   packet flagged and RS_UNCORRECTABLE of A 0, because A streams on
  //   (doc/interface.rst, Partial reception)
  // * B and C equal from their packet 11 of the multiplex frame carried by
  //   the first OFDM frame of the new epoch (doc/interface.rst, doc/rs.rst),
  //   with no flagged packet of any layer and RS_UNCORRECTABLE of each 0
  task automatic test_leave_dqpsk();
    hier_a_clean = 1'b1;
    hier_sp_optional = 1'b1;
    hier_frame_forced = 1'b1;
    leave_coherent = hier_layer_used(2) ? 2 : 1;
    if (leave_coherent == 2) hier_commit_index = 202;
    test_hier_partial_leave();
    leave_dqpsk_done();
  endtask

  task automatic leave_dqpsk_poll(input logic [31:0] status, input logic [31:0] irq_status,
                                  input bit switched);
    if (!status[STATUS_GI_LOCK] || !status[STATUS_OFFSET_LOCK] || status[STATUS_FRAME_LOCK])
      $fatal(1, "STATUS 0x%03h at symbol %0d, GI and offset lock without TMCC frame lock expected",
             status, symbol_now());
    if (partial_rx && symbol_now() >= FRAME_SYMBOLS + 8 && !dut.prune)
      $fatal(1, "pruning lifted in partial reception at symbol %0d (STATUS 0x%03h)", symbol_now(),
             status);
    if (switched && leave_from < 0) begin
      leave_from = rs_packets[leave_coherent];
      leave_switch_symbol = symbol_now();
      $display("STATUS 0x%03h at the switch, SP_LOCK %0d", status, status[STATUS_SP_LOCK]);
      if (hier_commit_index == 202 && status[STATUS_SP_LOCK])
        $fatal(1, "SP_LOCK high at the switch after a commit in symbol 202 or 203");
    end

    if (irq_status[IRQ_LOCK_LOST]) begin
      if (leave_sp_held)
        $fatal(1, "LOCK_LOST at symbol %0d after SP lock was taken for layer %0d", symbol_now(),
               leave_coherent);
      leave_lost_pruned++;
      $display("LOCK_LOST at symbol %0d with STATUS 0x%03h, a fall of the SP lock before it is required",
               symbol_now(), status);
    end

    if (leave_from >= 0 && status[STATUS_SP_LOCK] && !leave_sp_held) begin
      leave_sp_held = 1'b1;
      $display("SP_LOCK at symbol %0d after the switch at %0d, %0d packets of layer %0d out of zk_rs",
               symbol_now(), leave_switch_symbol, rs_packets[leave_coherent] - leave_from,
               leave_coherent);
    end
    if (leave_sp_held && !status[STATUS_SP_LOCK])
      $fatal(1, "SP_LOCK fell at symbol %0d while layer %0d is received", symbol_now(),
             leave_coherent);
    if (leave_from >= 0 && rs_packets[leave_coherent] > leave_from && !status[STATUS_SP_LOCK])
      $fatal(1, "%0d packets of layer %0d out of zk_rs at symbol %0d without SP_LOCK",
             rs_packets[leave_coherent] - leave_from, leave_coherent, symbol_now());
  endtask

  task automatic leave_dqpsk_done();
    logic [31:0] status, uncorrectable;
    poll_status(status);
    if (!leave_sp_held || !status[STATUS_SP_LOCK])
      $fatal(1, "no SP_LOCK after leaving partial reception (STATUS 0x%03h)", status);
    for (int l = 0; l < 3; l++) begin
      apb.read_ok(ADDR_COUNT_BASE + 16'(16 * l + 4 * COUNT_RS_UNCORRECTABLE), uncorrectable);
      if (uncorrectable != 0 || rs_errored[l] != 0)
        $fatal(1, "layer %0d: RS_UNCORRECTABLE %0d, %0d flagged packets out of zk_rs", l,
               uncorrectable, rs_errored[l]);
    end
    if (count_error != 0) $fatal(1, "%0d flagged packets in the TS", count_error);
    $display("left partial reception on a DQPSK center segment: %0d LOCK_LOST in partial reception, %0d packets of layer %0d out of zk_rs, none flagged",
             leave_lost_pruned, rs_packets[leave_coherent] - leave_from, leave_coherent);
  endtask
