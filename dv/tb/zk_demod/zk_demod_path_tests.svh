  // settings of the path-selection tests, from path.txt
  logic [31:0] path_word = '0;
  int          path_handover = -1;
  int          path_compare_from = 0;
  int          path_model_offset = 0;
  int          path_model_moves = 0;
  localparam int PathMoveMargin = 2;

  // zk_sync window moves, zk_chest path reports and GI lock, seen at the
  // instance connections of zk_demod
  bit          path_watch = 1'b0;
  bit          path_locked = 1'b0;
  int          path_losses = 0;
  int          path_reports = 0;
  int          path_moves = 0;
  int          path_moves_after = 0;
  int          path_offset = 0;

  int          path_first = 0;
  int          path_last = 0;

  always @(posedge clk) begin
    int first, last, move;
    if (!rst_n || !dut.dp_rst_n) begin
      path_locked = 1'b0;
    end else if (path_watch) begin
      if (dut.gi_lock) begin
        path_locked = 1'b1;
      end else if (path_locked) begin
        path_locked = 1'b0;
        path_losses++;
        $display("GI lock lost at symbol %0d, cycle %0d", symbol_now(), cycle);
      end
      // reports are listed where they change
      if (dut.path_valid) begin
        first = int'($signed(dut.first_path));
        last = int'($signed(dut.last_path));
        path_reports++;
        if (path_reports == 1 || first != path_first || last != path_last)
          $display("path report %0d at symbol %0d: first %0d, last %0d", path_reports,
                   symbol_now(), first, last);
        path_first = first;
        path_last  = last;
      end
      if (dut.td_valid && dut.td_tag.window_move != 0) begin
        move = int'($signed(dut.td_tag.window_move));
        path_moves++;
        path_offset += move;
        if (path_handover >= 0 && symbol_now() >= path_handover) path_moves_after++;
        $display("window move %0d at symbol %0d, offset now %0d", move, symbol_now(), path_offset);
      end
    end
  end

  task automatic path_read();
    int fd, n;
    fd = $fopen("path.txt", "r");
    if (fd == 0) $fatal(1, "cannot open path.txt");
    n = $fscanf(fd, "%d %d %d %d %d", path_word, path_handover, path_compare_from,
                path_model_offset, path_model_moves);
    if (n != 5) $fatal(1, "path.txt: %0d fields", n);
    $fclose(fd);
  endtask

  // the TS against the model in order from the first error-free data packet
  // (after path_compare_from), with the window placement and the lock
  // watched throughout
  task automatic test_path();
    logic [31:0] status;
    int limit, next_summary;
    path_read();
    if (expected.size() == 0) $fatal(1, "no expected packets for %s", test_name);
    slot_check = 1'b1;
    content_check = path_compare_from == 0;
    sink.ready_percent = 80;
    path_watch = 1'b1;
    bring_up(1'b1, 1'b1, 16);
    limit = first_symbol + int'((budget - 200000) / (longint'(symbol_samples) * spacing));
    if (limit > first_symbol + sample_count / symbol_samples - 1)
      limit = first_symbol + sample_count / symbol_samples - 1;
    next_summary = symbol_now() + 8;
    while (!compare_done) begin
      repeat (20000) @(negedge clk);
      poll_status(status);
      if (!content_check && symbol_now() >= path_compare_from) begin
        content_check = 1'b1;
        $display("comparing from symbol %0d, after %0d errored packets", symbol_now(),
                 count_error);
      end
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

    if (path_reports == 0) $fatal(1, "zk_chest made no path report");
    if (path_losses != 0) $fatal(1, "GI lock lost %0d times", path_losses);
    if (path_handover >= 0 && path_moves_after != 1)
      $fatal(1, "%0d window moves after the handover at symbol %0d, expected one", path_moves_after,
             path_handover);
    if (path_model_moves < 0)
      $fatal(1, "the bit-true chain found no lock on this case, so the window offset is not compared");
    // report timing is free, so a report one sample off may leave the
    // offset within the move margin of the model's
    if (path_offset > path_model_offset + PathMoveMargin ||
        path_offset < path_model_offset - PathMoveMargin)
      $fatal(1, "window offset %0d after %0d moves, the model's %0d after %0d", path_offset,
             path_moves, path_model_offset, path_model_moves);
    $display("window offset %0d after %0d moves (model %0d after %0d), %0d path reports",
             path_offset, path_moves, path_model_offset, path_model_moves, path_reports);
  endtask
