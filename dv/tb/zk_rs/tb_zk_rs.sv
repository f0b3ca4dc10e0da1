module tb_zk_rs;
  import zk_pkg::*;

  localparam int LAYERS = zk_build_pkg::LAYERS;
  localparam int WATCHDOG = 4000000;
  localparam int STALL_LIMIT = 200000;
  localparam int PACKET_BYTES = 188;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  logic dp_rst_n;
  logic byte_valid;
  logic byte_ready;
  logic [7:0] byte_data;
  zk_btag_t byte_tag;
  logic pkt_valid;
  logic pkt_ready;
  logic [7:0] pkt_data;
  zk_pkt_tag_t pkt_tag;
  logic [LAYERS-1:0] restart;
  logic [LAYERS-1:0] switch_pulse;
  logic [LAYERS-1:0] locked;
  logic [LAYERS-1:0] corrected;
  logic [LAYERS-1:0] uncorrectable;
  zk_tbus_req_t tbus_req;
  zk_tbus_rsp_t tbus_rsp;

  zk_rs u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_dp_rst_n     (dp_rst_n),
      .i_test_mode    (1'b0),
      .i_byte_valid   (byte_valid),
      .o_byte_ready   (byte_ready),
      .i_byte_data    (byte_data),
      .i_byte_tag     (byte_tag),
      .o_pkt_valid    (pkt_valid),
      .i_pkt_ready    (pkt_ready),
      .o_pkt_data     (pkt_data),
      .o_pkt_tag      (pkt_tag),
      .i_restart      (restart),
      .i_switch       (switch_pulse),
      .o_locked       (locked),
      .o_corrected    (corrected),
      .o_uncorrectable(uncorrectable),
      .i_tbus_req     (tbus_req),
      .o_tbus_rsp     (tbus_rsp)
  );

  // expected packets
  typedef struct {
    int segment;
    int layer;
    bit frame_first;
    int frame;
    int skip;
    int epoch;
    bit error;
    bit corrected;
    int symbols;
    logic [7:0] data[PACKET_BYTES];
  } packet_t;

  packet_t expected[$];
  int segment_count;
  string input_lines[$];

  int valid_pct;
  int ready_pct;
  int junk_pct;
  int junk_bytes;
  bit throughput;
  longint cycle;
  int segment;
  int received_packets;
  int segment_packets[8];
  int expected_uncorrectable[LAYERS];
  int expected_corrected[LAYERS];
  int seen_uncorrectable[LAYERS];
  int seen_corrected[LAYERS];
  bit has_dp_reset;
  int held_restarts;
  bit no_gap;
  longint last_progress;

  // throughput window
  longint first_accept;
  longint last_accept;
  longint accepted;

  function automatic int hex_value(string text);
    int value;
    void'($sscanf(text, "%h", value));
    return value;
  endfunction

  task automatic load_files();
    int fd;
    string line;
    int code;
    fd = $fopen("input.txt", "r");
    if (fd == 0) $fatal(1, "cannot open input.txt");
    while (!$feof(
        fd
    )) begin
      code = $fgets(line, fd);
      if (code > 1) input_lines.push_back(line);
    end
    $fclose(fd);

    fd = $fopen("expected.txt", "r");
    if (fd == 0) $fatal(1, "cannot open expected.txt");
    segment_count = 0;
    while (!$feof(
        fd
    )) begin
      string kind;
      code = $fgets(line, fd);
      if (code <= 1) continue;
      void'($sscanf(line, "%s", kind));
      if (kind == "S") begin
        segment_count++;
      end else if (kind == "P") begin
        packet_t packet;
        int layer, frame_first, frame, skip, epoch, error, fixed, symbols;
        string hex;
        if ($sscanf(
                line, "P %d %d %d %d %h %d %d %d %s", layer, frame_first, frame, skip, epoch, error, fixed,
                symbols, hex
            ) != 9)
          $fatal(1, "cannot parse expected line: %s", line);
        if (hex.len() != 2 * PACKET_BYTES) $fatal(1, "bad packet length in: %s", line);
        packet.segment = segment_count - 1;
        packet.layer = layer;
        packet.frame_first = frame_first[0];
        packet.frame = frame;
        packet.skip = skip;
        packet.epoch = epoch;
        packet.error = error[0];
        packet.corrected = fixed[0];
        packet.symbols = symbols;
        for (int index = 0; index < PACKET_BYTES; index++) begin
          packet.data[index] = 8'(hex_value(hex.substr(2 * index, 2 * index + 1)));
        end
        if (packet.segment == segment_count - 1 && error != 0) expected_uncorrectable[layer]++;
        if (fixed != 0) expected_corrected[layer]++;
        expected.push_back(packet);
      end else begin
        $fatal(1, "cannot parse expected line: %s", line);
      end
    end
    $fclose(fd);
    if (expected.size() == 0) $fatal(1, "no expected packets");
  endtask

  // table bus access, checked against the expected answer
  task automatic table_access(bit write, int index, int value, bit expect_err, int expect_data);
    if (!no_gap) @(negedge clk);
    tbus_req.valid = 1'b1;
    tbus_req.write = write;
    tbus_req.table_id = TABLE_ED_SEED;
    tbus_req.index = 16'(index);
    tbus_req.wdata = 32'(value);
    do @(posedge clk); while (!tbus_rsp.ack);
    if (tbus_rsp.err !== expect_err) begin
      $fatal(1, "table %s index %0d: err %b expected %b", write ? "write" : "read", index,
             tbus_rsp.err, expect_err);
    end
    if (!write && !expect_err && tbus_rsp.rdata !== 32'(expect_data)) begin
      $fatal(1, "table read: %h expected %h", tbus_rsp.rdata, expect_data);
    end
    @(negedge clk);
    tbus_req.valid = 1'b0;
    @(negedge clk);
    if (tbus_rsp.ack) $fatal(1, "table ack held for more than one cycle");
  endtask

  // hold the input idle until the byte register has been issued
  task automatic quiesce();
    @(negedge clk);
    byte_valid = 1'b0;
    do @(negedge clk); while (!byte_ready);
    @(negedge clk);
  endtask

  task automatic drive_byte(int data, int layer, int frame_start, int epoch, int frame);
    if (!throughput && !no_gap) begin
      while ($urandom_range(
          99
      ) >= valid_pct) begin
        byte_valid = 1'b0;
        @(negedge clk);
      end
    end
    // bytes with the tag's valid low, or of a layer the build lacks, must vanish
    while ($urandom_range(
        99
    ) < junk_pct) begin
      byte_valid = 1'b1;
      byte_data = 8'($urandom);
      byte_tag.frame_start = 1'($urandom);
      byte_tag.epoch = 4'($urandom);
      byte_tag.frame = 2'($urandom);
      if ($urandom_range(3) == 0) begin
        byte_tag.layer = LAYER_NULL;
        byte_tag.valid = 1'b1;
      end else begin
        byte_tag.layer = zk_layer_e'(layer);
        byte_tag.valid = 1'b0;
      end
      do @(posedge clk); while (!byte_ready);
      #0.1;
      @(negedge clk);
      junk_bytes++;
    end
    byte_valid = 1'b1;
    byte_data = 8'(data);
    byte_tag.layer = zk_layer_e'(layer);
    byte_tag.frame_start = frame_start[0];
    byte_tag.epoch = 4'(epoch);
    byte_tag.frame = 2'(frame);
    byte_tag.valid = 1'b1;
    do @(posedge clk); while (!byte_ready);
    #0.1;
    @(negedge clk);
    byte_valid = 1'b0;
    no_gap = 1'b0;
  endtask

  task automatic full_reset();
    byte_valid = 1'b0;
    rst_n = 1'b0;
    // packets of the segment before that have not left are lost with the reset
    segment++;
    repeat ($urandom_range(2, 20)) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic data_path_reset();
    int hold;
    byte_valid = 1'b0;
    dp_rst_n = 1'b0;
    segment++;
    hold = $urandom_range(2, 20);
    repeat (hold) @(negedge clk);
    dp_rst_n = 1'b1;
  endtask

  task automatic run_input();
    foreach (input_lines[line_index]) begin
      string line;
      string kind;
      line = input_lines[line_index];
      void'($sscanf(line, "%s", kind));
      if (kind == "B") begin
        int data, layer, frame_start, epoch, frame;
        if ($sscanf(line, "B %h %d %d %h %d", data, layer, frame_start, epoch, frame) != 5)
          $fatal(1, "cannot parse input line: %s", line);
        drive_byte(data, layer, frame_start, epoch, frame);
      end else if (kind == "T") begin
        int quiet, err, value;
        void'($sscanf(line, "T %d %d %h", quiet, err, value));
        if (quiet != 0) quiesce();
        table_access(1'b1, 0, value, err[0], 0);
        table_access(1'b1, 1, value, 1'b1, 0);
      end else if (kind == "Q") begin
        int value;
        void'($sscanf(line, "Q %h", value));
        table_access(1'b0, 0, 0, 1'b0, value);
        table_access(1'b0, 3, 0, 1'b1, 0);
      end else if (kind == "R") begin
        int layer;
        void'($sscanf(line, "R %d", layer));
        quiesce();
        restart[layer] = 1'b1;
        @(negedge clk);
        restart = '0;
      end else if (kind == "H") begin
        int layer;
        // a sync byte of the old stream, accepted in the restart's own cycle
        void'($sscanf(line, "H %d", layer));
        quiesce();
        byte_valid = 1'b1;
        byte_data = 8'h47;
        byte_tag = '0;
        byte_tag.layer = zk_layer_e'(layer);
        byte_tag.valid = 1'b1;
        restart[layer] = 1'b1;
        @(posedge clk);
        if (!byte_ready) $fatal(1, "held byte not accepted in the restart's cycle");
        @(negedge clk);
        byte_valid = 1'b0;
        restart = '0;
        held_restarts++;
      end else if (kind == "W") begin
        int layer;
        // in-band: no wait for the output, bytes of the old stream follow the pulse
        void'($sscanf(line, "W %d", layer));
        switch_pulse[layer] = 1'b1;
        @(negedge clk);
        switch_pulse = '0;
      end else if (kind == "D" || kind == "X") begin
        has_dp_reset = 1'b1;
        if (kind == "D") data_path_reset();
        else full_reset();
        // the next byte is offered in the first cycle after the reset
        no_gap = 1'b1;
      end else begin
        $fatal(1, "cannot parse input line: %s", line);
      end
    end
    byte_valid = 1'b0;
  endtask

  // output checker
  int out_index;
  int out_layer;
  packet_t current;
  bit in_packet;

  task automatic take_packet(int layer);
    int found;
    found = -1;
    foreach (expected[index]) begin
      if (expected[index].layer == layer && expected[index].segment == segment) begin
        found = index;
        break;
      end
      if (expected[index].segment > segment) break;
    end
    if (found < 0) $fatal(1, "packet of layer %0d in segment %0d not expected", layer, segment);
    current = expected[found];
    expected.delete(found);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!dp_rst_n || !rst_n) begin
      // packets of the old segment that did not come out are lost with the reset
      in_packet <= 1'b0;
      while (expected.size() > 0 && expected[0].segment < segment) void'(expected.pop_front());
    end else if (pkt_valid && pkt_ready) begin
      last_progress <= cycle;
      if (!in_packet) begin
        if (!pkt_tag.packet_start) $fatal(1, "packet does not begin with packet_start");
        take_packet(int'(pkt_tag.layer));
        if ($test$plusargs("trace"))
          $display(
              "%0d packet layer %0d error %b corrected %b",
              cycle,
              current.layer,
              current.error,
              current.corrected
          );
        out_index = 0;
        out_layer = int'(pkt_tag.layer);
        in_packet <= 1'b1;
      end else if (pkt_tag.packet_start) begin
        $fatal(1, "packet_start inside a packet");
      end
      if (int'(pkt_tag.layer) != out_layer) $fatal(1, "layer changed inside a packet");
      if (pkt_tag.error !== current.error) begin
        $fatal(1, "layer %0d byte %0d: error flag %b expected %b", out_layer, out_index,
               pkt_tag.error, current.error);
      end
      if (pkt_tag.frame_start !== current.frame_first) $fatal(1, "frame_start flag mismatch");
      if (int'(pkt_tag.frame) != current.frame || int'(pkt_tag.skip) != current.skip) begin
        $fatal(1, "frame %0d skip %0d expected %0d %0d", pkt_tag.frame, pkt_tag.skip,
               current.frame, current.skip);
      end
      if (int'(pkt_tag.epoch) != current.epoch) begin
        $fatal(1, "epoch %0d expected %0d", pkt_tag.epoch, current.epoch);
      end
      if (pkt_data !== current.data[out_index]) begin
        $fatal(1, "layer %0d packet %0d byte %0d: %h expected %h (error %b)", out_layer,
               received_packets, out_index, pkt_data, current.data[out_index], current.error);
      end
      if (pkt_tag.packet_end !== (out_index == PACKET_BYTES - 1)) $fatal(1, "packet_end misplaced");
      out_index++;
      if (out_index == PACKET_BYTES) begin
        in_packet <= 1'b0;
        received_packets++;
        segment_packets[segment]++;
      end
    end
  end

  always @(posedge clk) begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (corrected[layer] && rst_n && dp_rst_n) begin
        seen_corrected[layer]++;
        if ($test$plusargs("trace")) $display("%0d corrected event layer %0d", cycle, layer);
      end
      if (uncorrectable[layer] && rst_n && dp_rst_n) seen_uncorrectable[layer]++;
    end
    // the rate is measured from the first packet out, once every layer is locked and decoding
    if (byte_valid && byte_ready && received_packets > 0 && rst_n && dp_rst_n) begin
      if (accepted == 0) first_accept = cycle;
      last_accept = cycle;
      accepted++;
    end
  end

  // input stalls after the first packet, by cause, to explain a low rate
  int stall_room;
  int stall_slot;
  // cycles in which a decoded codeword waits because its layer still holds an unsent result
  int result_wait;
  always @(posedge clk) begin
    if (rst_n && dp_rst_n && |(u_dut.slot_busy & ~u_dut.result_free)) result_wait++;
    if (received_packets > 0 && u_dut.u_deint.in_valid_r && u_dut.u_deint.layer_ok &&
        u_dut.u_deint.enters && !u_dut.u_deint.a_valid_r && !u_dut.u_deint.issue) begin
      if (u_dut.u_deint.byte_store && !u_dut.u_deint.i_ring_room[u_dut.u_deint.layer]) stall_room++;
      if (u_dut.u_deint.byte_last && u_dut.u_deint.i_slot_busy[u_dut.u_deint.layer]) stall_slot++;
    end
  end

  // clocks from the last byte of a codeword leaving the input register to its packet's first byte
  longint last_taken  [LAYERS][$];
  longint latency_min;
  longint latency_max;
  always @(posedge clk) begin
    if (!rst_n || !dp_rst_n) begin
      foreach (last_taken[layer]) last_taken[layer].delete();
    end else begin
      if (u_dut.u_deint.issue && u_dut.u_deint.byte_last) begin
        last_taken[u_dut.u_deint.layer].push_back(cycle);
      end
      if (pkt_valid && pkt_ready && pkt_tag.packet_start && last_taken[pkt_tag.layer].size() > 0)
      begin
        longint latency;
        latency = cycle - last_taken[pkt_tag.layer].pop_front();
        if (latency_min == 0 || latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
      end
    end
  end

  // port trace for the gate-level replay, one line per clock as sampled at the edge
  int trace_fd;
  string trace_file;

  initial begin
    trace_fd = 0;
    if ($value$plusargs("record=%s", trace_file)) begin
      trace_fd = $fopen(trace_file, "w");
      if (trace_fd == 0) $fatal(1, "cannot open %s", trace_file);
    end
  end

  always @(posedge clk) begin
    if (trace_fd != 0) begin
      $fwrite(trace_fd, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n", rst_n, dp_rst_n,
              byte_valid, byte_data, byte_tag, pkt_ready, restart, switch_pulse, tbus_req,
              byte_ready, pkt_valid, pkt_data, pkt_tag, locked, corrected, uncorrectable, tbus_rsp);
    end
  end

  final begin
    if (trace_fd != 0) $fclose(trace_fd);
  end

  // ready on the output side
  always @(negedge clk) begin
    pkt_ready <= throughput ? 1'b1 : ($urandom_range(99) < ready_pct);
  end

  initial begin
    if (!$value$plusargs("valid_pct=%d", valid_pct)) valid_pct = 70;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("junk_pct=%d", junk_pct)) junk_pct = 0;
    throughput = $test$plusargs("throughput");
    rst_n = 1'b0;
    dp_rst_n = 1'b0;
    byte_valid = 1'b0;
    byte_data = '0;
    byte_tag = '0;
    restart = '0;
    switch_pulse = '0;
    tbus_req = '0;
    cycle = 0;
    segment = 0;
    load_files();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    dp_rst_n = 1'b1;
    run_input();
    // drain
    while (expected.size() > 0) @(negedge clk);
    repeat (3000) @(negedge clk);
    if (in_packet) $fatal(1, "output stopped inside a packet");
    if (has_dp_reset && segment_packets[0] == 0) $fatal(1, "no packet before the reset");
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (!has_dp_reset && seen_uncorrectable[layer] != expected_uncorrectable[layer]) begin
        $fatal(1, "layer %0d: %0d uncorrectable events, expected %0d", layer,
               seen_uncorrectable[layer], expected_uncorrectable[layer]);
      end
      if (!has_dp_reset && seen_corrected[layer] != expected_corrected[layer]) begin
        $fatal(1, "layer %0d: %0d corrected events, expected %0d", layer, seen_corrected[layer],
               expected_corrected[layer]);
      end
      $display("layer %0d: %0d corrected, %0d uncorrectable", layer, seen_corrected[layer],
               seen_uncorrectable[layer]);
    end
    $display("%0d packets checked", received_packets);
    if (held_restarts > 0) $display("%0d restarts with a sync byte taken in their cycle", held_restarts);
    $display("%0d clocks with a codeword waiting for its layer's result register", result_wait);
    if (junk_pct > 0 && junk_bytes < 100) begin
      $fatal(1, "only %0d discarded bytes were offered", junk_bytes);
    end
    if ($test$plusargs("expect_result_wait") && result_wait == 0) begin
      $fatal(1, "the backpressure did not fill a ring with two packets");
    end
    if (throughput) begin
      real rate;
      rate = real'(accepted) / real'(last_accept - first_accept + 1);
      $display("throughput: %0d bytes in %0d clocks, %.4f bytes per clock", accepted,
               last_accept - first_accept + 1, rate);
      $display("packet latency: %0d to %0d clocks", latency_min, latency_max);
      $display("input stalls: %0d clocks on a full ring, %0d on a busy syndrome slot", stall_room,
               stall_slot);
      if (rate < 0.5) $fatal(1, "throughput %.4f below one byte per two clocks", rate);
    end
    $display("TEST PASSED");
    $finish;
  end

  // watchdogs
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

  always @(posedge clk) begin
    if (cycle - last_progress > STALL_LIMIT && expected.size() != 0)
      $display("next expected: layer %0d segment %0d frame_first %0d skip %0d", expected[0].layer,
               expected[0].segment, expected[0].frame_first, expected[0].skip);
    if (cycle - last_progress > STALL_LIMIT)
      $fatal(1, "watchdog: no packet for %0d cycles, %0d received, %0d expected still", STALL_LIMIT,
             received_packets, expected.size());
  end

  // cover points
  covergroup cg_rs_errors with function sample (int symbols);
    errors: coverpoint symbols {bins value[] = {[0 : 8]}; bins nine_or_more = {[9 : $]};}
  endgroup

  cg_rs_errors errors_cover = new;

  always @(posedge clk) begin
    if (rst_n && dp_rst_n && pkt_valid && pkt_ready && pkt_tag.packet_end) begin
      errors_cover.sample(current.symbols);
    end
  end

  zk_reset_cover u_reset_cover (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_dp_rst_n(dp_rst_n),
      .i_traffic (byte_valid)
  );

endmodule
