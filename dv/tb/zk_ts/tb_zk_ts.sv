module tb_zk_ts;
  import zk_pkg::*;

  localparam int MAX_PACKETS = 16384;
  localparam int MAX_LINES = 16384;
  localparam int MAX_EVENTS = 8;
  localparam int BYTES = TS_PACKET_BYTES;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // dut ports
  logic rst_n;
  logic dp_rst_n;
  logic pkt_valid;
  logic pkt_ready;
  logic [7:0] pkt_data;
  zk_pkt_tag_t pkt_tag;
  logic sample_strobe;
  logic frame_start;
  zk_frame_t frame;
  zk_epoch_t epoch;
  zk_mode_e mode;
  zk_gi_e gi;
  logic [7:0] output_delay;
  logic [1:0] switch_source;
  logic bank_active;
  logic [1:0] bank_ready;
  logic [1:0] bank_source;
  logic bank_switch;
  logic bank_new;
  logic bank_error;
  logic [LAYERS_MAX-1:0] drop;
  logic [LAYERS_MAX-1:0] late;
  zk_tbus_req_t tbus_req;
  zk_tbus_rsp_t tbus_rsp;
  logic ts_tvalid;
  logic ts_tready;
  logic [7:0] ts_tdata;
  logic ts_tlast;
  logic [2:0] ts_tuser;

  zk_ts u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_dp_rst_n      (dp_rst_n),
      .i_test_mode     (1'b0),
      .i_pkt_valid     (pkt_valid),
      .o_pkt_ready     (pkt_ready),
      .i_pkt_data      (pkt_data),
      .i_pkt_tag       (pkt_tag),
      .i_sample_strobe (sample_strobe),
      .i_frame_start   (frame_start),
      .i_frame         (frame),
      .i_epoch         (epoch),
      .i_mode          (mode),
      .i_gi            (gi),
      .i_output_delay  (output_delay),
      .i_switch_source (switch_source),
      .i_bank_active   (bank_active),
      .i_bank_ready    (bank_ready),
      .i_bank_source   (bank_source),
      .o_bank_switch   (bank_switch),
      .o_bank_new      (bank_new),
      .o_bank_error    (bank_error),
      .o_drop          (drop),
      .o_late          (late),
      .i_tbus_req      (tbus_req),
      .o_tbus_rsp      (tbus_rsp),
      .o_ts_tvalid     (ts_tvalid),
      .i_ts_tready     (ts_tready),
      .o_ts_tdata      (ts_tdata),
      .o_ts_tlast      (ts_tlast),
      .o_ts_tuser      (ts_tuser)
  );

  // configuration from gen.py
  int cfg_slots;
  int cfg_symbol;
  int cfg_period;
  int cfg_slot;
  int cfg_delay;
  int cfg_start;
  int cfg_frame;
  int cfg_boundaries;
  int cfg_tready;
  int cfg_packets;
  int cfg_lines;
  int cfg_late[3];
  int cfg_count_drops;
  int cfg_drop_layers;
  int cfg_peak[3];
  int cfg_ready1;
  int cfg_load_bank1;
  int cfg_mark_at;
  int cfg_kept_place;
  int cfg_reset_kind;
  int cfg_reset_at;
  int cfg_restart_at;
  int cfg_mode;
  int cfg_gi;
  int stall_at[4];
  int stall_len[4];
  int stalls;
  int event_line[MAX_EVENTS];
  int event_switch[MAX_EVENTS];
  int event_bank[MAX_EVENTS];
  int events;
  int boundary_at[64];
  int boundary_frame[64];
  int boundary_epoch[64];
  int boundaries;
  int epoch_source[16];

  int pk_time[MAX_PACKETS];
  int pk_layer[MAX_PACKETS];
  int pk_frame_start[MAX_PACKETS];
  int pk_frame[MAX_PACKETS];
  int pk_skip[MAX_PACKETS];
  int pk_error[MAX_PACKETS];
  int pk_epoch[MAX_PACKETS];
  logic [31:0] pk_id[MAX_PACKETS];
  bit id_error[logic [31:0]];

  int exp_tuser[MAX_LINES];
  logic [31:0] exp_id[MAX_LINES];
  int exp_check[MAX_LINES];
  int exp_layer[MAX_LINES];
  int exp_due[MAX_LINES];
  int exp_count;
  int map_entry[2][8192];

  task automatic read_files();
    int fd;
    int code;
    string name;
    int value;
    int source_epoch;
    stalls = 0;
    events = 0;
    boundaries = 0;
    cfg_reset_kind = 0;
    cfg_reset_at = -1;
    cfg_restart_at = -1;
    foreach (epoch_source[i]) epoch_source[i] = 0;
    fd = $fopen("config.txt", "r");
    if (fd == 0) $fatal(1, "no config.txt");
    forever begin
      code = $fscanf(fd, "%s %d\n", name, value);
      if (code != 2) $fatal(1, "config.txt: unparsed line");
      if (name == "end") break;
      case (name)
        "mode": cfg_mode = value;
        "gi": cfg_gi = value;
        "slots": cfg_slots = value;
        "symbol": cfg_symbol = value;
        "strobe_period": cfg_period = value;
        "slot_clocks": cfg_slot = value;
        "delay": cfg_delay = value;
        "start": cfg_start = value;
        "frame": cfg_frame = value;
        "boundaries": cfg_boundaries = value;
        "tready": cfg_tready = value;
        "packets": cfg_packets = value;
        "lines": cfg_lines = value;
        "stall_at": stall_at[stalls] = value;
        "stall_len": begin
          stall_len[stalls] = value;
          stalls++;
        end
        "late0": cfg_late[0] = value;
        "late1": cfg_late[1] = value;
        "late2": cfg_late[2] = value;
        "count_drops": cfg_count_drops = value;
        "drop_layers": cfg_drop_layers = value;
        "peak0": cfg_peak[0] = value;
        "peak1": cfg_peak[1] = value;
        "peak2": cfg_peak[2] = value;
        "ready1": cfg_ready1 = value;
        "load_bank1": cfg_load_bank1 = value;
        "mark_at": cfg_mark_at = value;
        "kept_place": cfg_kept_place = value;
        "event_line": event_line[events] = value;
        "event_switch": event_switch[events] = value;
        "event_bank": begin
          event_bank[events] = value;
          events++;
        end
        "reset_kind": cfg_reset_kind = value;
        "reset_at": cfg_reset_at = value;
        "restart_at": cfg_restart_at = value;
        "reset_frame": ;
        "boundary_at": boundary_at[boundaries] = value;
        "boundary_epoch": boundary_epoch[boundaries] = value;
        "boundary_frame": begin
          boundary_frame[boundaries] = value;
          boundaries++;
        end
        "source_epoch": source_epoch = value;
        "source_value": epoch_source[source_epoch] = value;
        default: $fatal(1, "config.txt: unknown key %s", name);
      endcase
    end
    $fclose(fd);

    fd = $fopen("packets.txt", "r");
    if (fd == 0) $fatal(1, "no packets.txt");
    for (int i = 0; i < cfg_packets; i++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %h\n",
          pk_time[i],
          pk_layer[i],
          pk_frame_start[i],
          pk_frame[i],
          pk_skip[i],
          pk_error[i],
          pk_epoch[i],
          pk_id[i]
      );
      if (code != 8) $fatal(1, "packets.txt: unparsed line %0d", i);
      id_error[pk_id[i]] = pk_error[i] != 0;
    end
    $fclose(fd);

    fd = $fopen("expected.txt", "r");
    if (fd == 0) $fatal(1, "no expected.txt");
    exp_count = 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(
          fd,
          "%d %h %d %d %d\n",
          exp_tuser[exp_count],
          exp_id[exp_count],
          exp_check[exp_count],
          exp_layer[exp_count],
          exp_due[exp_count]
      );
      if (code == 5) exp_count++;
      else if (code != -1) $fatal(1, "expected.txt: unparsed line %0d", exp_count);
    end
    $fclose(fd);

    fd = $fopen("map.txt", "r");
    if (fd == 0) $fatal(1, "no map.txt");
    for (int bank = 0; bank < 2; bank++) begin
      for (int slot = 0; slot < cfg_slots; slot++) begin
        code = $fscanf(fd, "%d\n", map_entry[bank][slot]);
        if (code != 1) $fatal(1, "map.txt: unparsed line");
      end
    end
    $fclose(fd);
  endtask

  // packet contents
  function automatic logic [7:0] payload(logic [31:0] id, int index);
    logic [31:0] mix;
    case (index)
      0: return 8'h47;
      1: return {id_error[id], 4'h0, id[30:28]};
      2: return 8'h10 + 8'(id[29:28]);
      3: return id[31:24];
      4: return id[23:16];
      5: return id[15:8];
      6: return id[7:0];
      default: begin
        mix = id * 32'h9E3779B1 + 32'(index) * 32'h85EBCA77;
        mix = mix ^ (mix >> 15);
        return mix[7:0];
      end
    endcase
  endfunction

  function automatic logic [7:0] null_payload(int index);
    case (index)
      0: return 8'h47;
      1: return 8'h1F;
      2: return 8'hFF;
      3: return 8'h10;
      default: return 8'hFF;
    endcase
  endfunction

  // time base
  longint cycle = 0;
  longint run_start = -1;
  int now;
  always @(posedge clk) cycle <= cycle + 1;
  assign now = (run_start < 0) ? -1 : int'(cycle - run_start);

  // recovered samples and frame boundaries, each epoch's source published as it opens
  always @(negedge clk) begin
    sample_strobe <= (run_start >= 0) && ((now + 1) % cfg_period == 0);
    frame_start   <= 1'b0;
    if (run_start < 0) switch_source <= '0;
    if (run_start >= 0) begin
      for (int n = 0; n < boundaries; n++) begin
        if (now + 1 == boundary_at[n]) begin
          frame_start <= 1'b1;
          frame <= zk_frame_t'(boundary_frame[n]);
          epoch <= zk_epoch_t'(boundary_epoch[n]);
          switch_source[boundary_epoch[n]%2] <= 1'(epoch_source[boundary_epoch[n]]);
        end
      end
    end
  end

  // zk_regs bank state
  bit mark_now = 1'b0;
  int mark_source;
  always @(posedge clk) begin
    if (!rst_n) begin
      bank_active <= 1'b0;
      bank_ready  <= '0;
      bank_source <= '0;
    end else begin
      if (mark_now) begin
        bank_ready[1]  <= 1'b1;
        bank_source[1] <= 1'(mark_source);
      end
      if (bank_switch) begin
        bank_active <= bank_new;
        bank_ready[bank_new] <= 1'b0;
      end
    end
  end

  task automatic mark_bank1(input int source);
    mark_source = source;
    mark_now = 1'b1;
    @(negedge clk);
    mark_now = 1'b0;
  endtask

  // table bus, the request may start in the current cycle
  task automatic tbus(input bit write, input int index, input int data, output bit err,
                      output int rdata);
    tbus_req.valid = 1'b1;
    tbus_req.write = write;
    tbus_req.table_id = TABLE_SLOT_MAP;
    tbus_req.index = 16'(index);
    tbus_req.wdata = 32'(data);
    do @(negedge clk); while (!tbus_rsp.ack);
    err = tbus_rsp.err;
    rdata = int'(tbus_rsp.rdata);
    tbus_req.valid = 1'b0;
  endtask

  task automatic load_bank(input int bank);
    bit err;
    int rdata;
    for (int slot = 0; slot < cfg_slots; slot++) begin
      tbus(1'b1, bank * 8192 + slot, map_entry[bank][slot], err, rdata);
      if (err) $fatal(1, "slot map write refused: bank %0d slot %0d", bank, slot);
      @(negedge clk);
    end
    for (int slot = 0; slot < cfg_slots; slot += 97) begin
      tbus(1'b0, bank * 8192 + slot, 0, err, rdata);
      if (err || rdata != map_entry[bank][slot])
        $fatal(1, "slot map readback: bank %0d slot %0d read %0d", bank, slot, rdata);
      @(negedge clk);
    end
  endtask

  // packet source
  int in_ptr = 0;
  int in_byte = 0;
  bit in_busy = 1'b0;
  bit in_hold = 1'b0;
  bit input_off = 1'b0;
  int fed[3];

  bit in_stalled = 1'b0;
  always @(posedge clk) begin
    in_stalled <= pkt_valid && !pkt_ready;
    if (pkt_valid && pkt_ready && rst_n && dp_rst_n) begin
      if (in_byte == BYTES - 1) begin
        fed[pk_layer[in_ptr]]++;
        in_busy <= 1'b0;
        in_byte <= 0;
        in_ptr  <= in_ptr + 1;
      end else begin
        in_byte <= in_byte + 1;
      end
    end
  end

  always @(negedge clk) begin
    if (!in_busy && !input_off && run_start >= 0 && in_ptr < cfg_packets &&
        now + 1 >= pk_time[in_ptr]) begin
      in_busy = 1'b1;
      in_byte = 0;
    end
    // valid holds until the transfer
    if (!in_stalled || !in_busy) pkt_valid = in_busy && ($urandom_range(0, 9) != 0);
    if (in_busy) begin
      pkt_data = payload(pk_id[in_ptr], in_byte);
      pkt_tag.layer = zk_layer_e'(pk_layer[in_ptr]);
      pkt_tag.packet_start = (in_byte == 0);
      pkt_tag.packet_end = (in_byte == BYTES - 1);
      pkt_tag.frame_start = pk_frame_start[in_ptr] != 0;
      pkt_tag.frame = zk_frame_t'(pk_frame[in_ptr]);
      pkt_tag.skip = zk_skip_t'(pk_skip[in_ptr]);
      pkt_tag.epoch = 4'(pk_epoch[in_ptr]);
      pkt_tag.error = pk_error[in_ptr] != 0;
    end
  end

  // stop the source under a reset, as zk_rs would, and skip to the restart
  task automatic input_reset();
    pkt_valid = 1'b0;
    in_busy   = 1'b0;
    in_byte   = 0;
    while (in_ptr < cfg_packets && pk_time[in_ptr] < cfg_restart_at) in_ptr++;
  endtask

  // sink
  bit sink_hold = 1'b0;
  always @(negedge clk) begin
    bit low;
    low = sink_hold || ($urandom_range(0, 99) >= cfg_tready);
    for (int i = 0; i < stalls; i++) begin
      if (now + 1 >= stall_at[i] && now + 1 < stall_at[i] + stall_len[i]) low = 1'b1;
    end
    ts_tready <= !low;
  end

  // output monitor
  logic [7:0] rx_data[BYTES];
  int rx_count = 0;
  logic [2:0] rx_user;
  int line = 0;
  int out_count[3];
  logic [31:0] last_id[3];
  bit have_last[3];
  int drops[3];
  int lates[3];
  int event_seen = 0;
  bit expect_idle = 1'b0;
  bit done = 1'b0;

  // a slot never leaves before it falls due, and unless stalled it finishes within one slot
  // of a bound that gives each packet its time on the sink after the later of its slot and
  // the packet before
  int first_byte_at = 0;
  int min_spacing = 1 << 30;
  bit pace_exempt = 1'b0;
  int pace_bound = 0;

  function automatic bit near_stall(int due);
    for (int i = 0; i < stalls; i++) begin
      if (due >= stall_at[i] - 3 * cfg_slot && due < stall_at[i] + 4 * stall_len[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic check_pace();
    int allowance;
    allowance = (BYTES * 100 / cfg_tready) * 5 / 4 + 64;
    if (first_byte_at < exp_due[line])
      $fatal(1, "line %0d: sent at %0d before its slot at %0d", line, first_byte_at, exp_due[line]);
    pace_bound = ((exp_due[line] > pace_bound) ? exp_due[line] : pace_bound) + allowance;
    if (pace_exempt || near_stall(exp_due[line])) pace_bound = now;
    else if (now > pace_bound + cfg_slot)
      $fatal(
          1,
          "line %0d: finished at %0d, slot due at %0d, bound %0d",
          line,
          now,
          exp_due[line],
          pace_bound
      );
  endtask

  task automatic check_packet();
    logic [31:0] id;
    bit is_null;
    int layer;
    is_null = (rx_user[1:0] == 2'd3);
    id = {rx_data[3], rx_data[4], rx_data[5], rx_data[6]};
    layer = int'(rx_user[1:0]);
    for (int i = 0; i < BYTES; i++) begin
      if (is_null && rx_data[i] != null_payload(i))
        $fatal(1, "line %0d: null packet byte %0d is %02x", line, i, rx_data[i]);
      if (!is_null && rx_data[i] != payload(id, i))
        $fatal(
            1,
            "line %0d: packet %08x byte %0d is %02x, sent %02x",
            line,
            id,
            i,
            rx_data[i],
            payload(
                id, i
            )
        );
    end
    if (!is_null) begin
      if (!id_error.exists(id)) $fatal(1, "line %0d: unknown packet %08x", line, id);
      if (int'(id[29:28]) != layer)
        $fatal(1, "line %0d: packet %08x on layer %0d", line, id, layer);
      if (rx_user[2] != id_error[id])
        $fatal(1, "line %0d: packet %08x error flag %0d", line, id, rx_user[2]);
      if (have_last[layer] && id <= last_id[layer])
        $fatal(1, "line %0d: packet %08x after %08x", line, id, last_id[layer]);
      have_last[layer] = 1'b1;
      last_id[layer]   = id;
      out_count[layer]++;
    end
    if (line >= exp_count) $fatal(1, "more packets than expected");
    if (exp_tuser[line] == 9) $fatal(1, "line %0d: output continued into the restart", line);
    check_pace();
    if (exp_check[line] != 0) begin
      if (int'(rx_user) != exp_tuser[line] || (!is_null && id != exp_id[line]))
        $fatal(
            1,
            "line %0d: got tuser %0d packet %08x, expected tuser %0d packet %08x (drops %0d %0d %0d)",
            line,
            rx_user,
            is_null ? 32'hFFFFFFFF : id,
            exp_tuser[line],
            exp_id[line],
            drops[0],
            drops[1],
            drops[2]
        );
    end else if (exp_layer[line] == 3) begin
      if (rx_user != 3'd3) $fatal(1, "line %0d: null slot sent tuser %0d", line, rx_user);
    end else if (!(rx_user == 3'd7 || layer == exp_layer[line])) begin
      $fatal(1, "line %0d: slot of layer %0d sent tuser %0d", line, exp_layer[line], rx_user);
    end
    line++;
    if (line == exp_count) done = 1'b1;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_count <= 0;
    end else if (ts_tvalid && ts_tready) begin
      if (expect_idle) $fatal(1, "output after the packet in flight at DP reset");
      if (rx_count == 0) begin
        rx_user = ts_tuser;
        if (now - first_byte_at < min_spacing && rx_user != 3'd3) min_spacing = now - first_byte_at;
        first_byte_at = now;
      end else if (ts_tuser != rx_user) $fatal(1, "line %0d: tuser changed within a packet", line);
      if (ts_tlast != (rx_count == BYTES - 1))
        $fatal(1, "line %0d: tlast %0d on byte %0d", line, ts_tlast, rx_count);
      rx_data[rx_count] = ts_tdata;
      if (rx_count == BYTES - 1) begin
        check_packet();
        rx_count <= 0;
      end else begin
        rx_count <= rx_count + 1;
      end
    end
  end

  // pool use per layer, and drops exactly when no place is free at a first byte
  int peak[3];
  logic [2:0] drop_expect = '0;

  always @(posedge clk) begin
    if (rst_n && dp_rst_n) begin
      for (int layer = 0; layer < zk_build_pkg::LAYERS; layer++) begin
        if (int'(u_dut.u_queue.used_r[layer]) > peak[layer]) begin
          peak[layer] = int'(u_dut.u_queue.used_r[layer]);
        end
      end
      if (drop != drop_expect) begin
        $fatal(1, "drop pulses %03b where the pool gives %03b", drop, drop_expect);
      end
    end
    drop_expect <= '0;
    if (pkt_valid && pkt_ready && pkt_tag.packet_start && rst_n && dp_rst_n) begin
      drop_expect[pkt_tag.layer] <= (int'(pkt_tag.layer) >= zk_build_pkg::LAYERS) ||
          (u_dut.u_queue.free_count_r == '0);
    end
  end

  // events
  always @(posedge clk) begin
    if (rst_n) begin
      for (int layer = 0; layer < 3; layer++) begin
        drops[layer] += int'(drop[layer]);
        lates[layer] += int'(late[layer]);
      end
      if (bank_switch || bank_error) begin
        if (event_seen >= events) $fatal(1, "unexpected bank event at line %0d", line);
        if (bank_switch != (event_switch[event_seen] != 0) ||
            (bank_switch && bank_new != 1'(event_bank[event_seen])))
          $fatal(
              1,
              "bank event %0d: switch %0d error %0d bank %0d",
              event_seen,
              bank_switch,
              bank_error,
              bank_new
          );
        if (!(line == event_line[event_seen] || line + 1 == event_line[event_seen]))
          $fatal(
              1,
              "bank event %0d at line %0d, expected at frame line %0d",
              event_seen,
              line,
              event_line[event_seen]
          );
        event_seen++;
      end
    end
  end

  // AXI4-Stream rules and reset behaviour
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) (ts_tvalid && !ts_tready) |=> ts_tvalid);
  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (ts_tvalid && !ts_tready) |=> $stable(
      {ts_tdata, ts_tlast, ts_tuser}
  ));
  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> (!ts_tvalid && !pkt_ready));
  a_no_input_in_dp_reset :
  assert property (@(posedge clk) !dp_rst_n |-> !pkt_ready);
  a_tbus_ack_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> !tbus_rsp.ack);

  // reset scenarios
  task automatic dp_reset_scenario();
    int flight_line;
    wait (now >= cfg_reset_at - 40);
    @(negedge clk);
    sink_hold   = 1'b1;
    pace_exempt = 1'b1;
    if (rx_count == 0 && !ts_tvalid) $fatal(1, "no packet in flight before DP reset");
    wait (now >= cfg_reset_at);
    @(negedge clk);
    dp_rst_n  = 1'b0;
    input_off = 1'b1;
    input_reset();
    flight_line = line;
    $display("DP reset with packet line %0d (tuser %0d) stalled after %0d bytes", line, ts_tuser,
             rx_count);
    repeat (200) @(negedge clk);
    sink_hold = 1'b0;
    wait (line == flight_line + 1);
    @(negedge clk);
    expect_idle = 1'b1;
    while (exp_tuser[line] != 9) line++;
    line++;
    // source back one clock early, so the first cycle out of DP reset carries a byte
    do @(negedge clk); while (now + 2 < cfg_restart_at);
    input_off = 1'b0;
    @(negedge clk);
    dp_rst_n = 1'b1;
    expect_idle = 1'b0;
    pace_exempt = 1'b0;
    $display("DP reset: packet in flight completed, output idle until the restart");
  endtask

  // place of the packet kept through the DP reset, where the test names one
  logic dp_rst_n_r = 1'b1;
  always @(posedge clk) begin
    dp_rst_n_r <= dp_rst_n;
    if (rst_n && dp_rst_n_r && !dp_rst_n && cfg_kept_place >= 0) begin
      if (!u_dut.u_queue.keep_any || int'(u_dut.u_queue.keep_place) != cfg_kept_place)
        $fatal(1, "DP reset keeps place %0d (kept %0d), expected place %0d",
               u_dut.u_queue.keep_place, u_dut.u_queue.keep_any, cfg_kept_place);
      $display("DP reset keeps place %0d", cfg_kept_place);
    end
  end

  task automatic rst_scenario();
    bit err;
    int rdata;
    wait (now >= cfg_reset_at);
    @(negedge clk);
    if (rx_count == 0 && !ts_tvalid) $display("note: no packet in flight at reset");
    rst_n = 1'b0;
    dp_rst_n = 1'b0;
    input_off = 1'b1;
    input_reset();
    repeat (64) @(negedge clk);
    while (exp_tuser[line] != 9) line++;
    line++;
    have_last = '{default: 1'b0};
    // first access in the first cycle out of reset
    rst_n = 1'b1;
    dp_rst_n = 1'b1;
    tbus(1'b1, 5, map_entry[0][5], err, rdata);
    if (err) $fatal(1, "table write refused right after reset");
    @(negedge clk);
    load_bank(0);
    input_off = 1'b0;
    $display("reset: slot map reloaded at %0d", now);
  endtask

  // illegal write to the bank in use, then a read back
  task automatic write_in_use_check();
    bit err;
    int rdata;
    int bank;
    bank = int'(bank_active);
    tbus(1'b1, bank * 8192 + 5, 3 - map_entry[bank][5], err, rdata);
    if (!err) $fatal(1, "write to the bank in use was accepted");
    @(negedge clk);
    tbus(1'b0, bank * 8192 + 5, 0, err, rdata);
    if (err || rdata != map_entry[bank][5]) $fatal(1, "bank in use changed by a refused write");
    @(negedge clk);
    tbus(1'b1, 16384, 0, err, rdata);
    if (!err) $fatal(1, "index past the table accepted");
    @(negedge clk);
  endtask

  // explicit flop enables, RAM chip enables and clock gates, all low while the unit has no work
  bit   quiet_check = 1'b0;
  logic queue_active;

  assign queue_active = u_dut.u_queue.pointer_en || u_dut.u_queue.base_en ||
      u_dut.u_queue.base_pending_r || u_dut.u_queue.u_ram.i_ce;

  logic [9:0] unit_active;

  assign unit_active = {
    u_dut.u_gate.enable || u_dut.u_timer_gate.enable || u_dut.u_queue_gate.enable,
    u_dut.drop_en,
    u_dut.u_timer.symbol_last_en,
    u_dut.u_timer.grid_en || u_dut.u_timer.backlog_en,
    u_dut.u_slot_map.word_en || u_dut.u_slot_map.rsp_en || u_dut.u_slot_map.u_ram.i_ce,
    u_dut.u_sender.engine_en,
    u_dut.u_sender.pulse_en,
    u_dut.u_sender.send_en,
    u_dut.u_sender.out_en,
    queue_active
  };

  always @(posedge clk) begin
    if (quiet_check && unit_active != '0) begin
      $fatal(
          1,
          "idle unit: enables %010b (gates, drop, symbol, timer, slot map, engine, pulse, send, out, queue)",
          unit_active);
    end
  end

  longint watchdog_limit;
  always @(posedge clk) begin
    if (run_start >= 0 && now > watchdog_limit) begin
      $fatal(1, "watchdog: %0d of %0d lines after %0d clocks", line, exp_count, now);
    end
  end

  initial begin
    read_files();
    watchdog_limit = longint'(cfg_start) + longint'(cfg_boundaries + 1) * cfg_frame + 200000;
    rst_n = 1'b0;
    dp_rst_n = 1'b0;
    pkt_valid = 1'b0;
    pkt_data = '0;
    pkt_tag = '0;
    frame = '0;
    epoch = '0;
    tbus_req = '0;
    mode = zk_mode_e'(cfg_mode);
    gi = zk_gi_e'(cfg_gi);
    output_delay = 8'(cfg_delay);
    fed = '{default: 0};
    out_count = '{default: 0};
    drops = '{default: 0};
    peak = '{default: 0};
    lates = '{default: 0};
    have_last = '{default: 1'b0};
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    dp_rst_n = 1'b1;
    @(negedge clk);

    load_bank(0);
    if (cfg_load_bank1 == 0) begin
      load_bank(1);
      if (cfg_ready1 >= 0) mark_bank1(cfg_ready1);
    end
    if ($test$plusargs("idle_check")) begin
      // no strobe, packet or table access until the run starts
      repeat (8) @(negedge clk);
      quiet_check = 1'b1;
      repeat (2000) @(negedge clk);
      quiet_check = 1'b0;
      $display("no flop, RAM or clock gate enable over 2000 idle clocks");
    end
    run_start = cycle;

    if (cfg_load_bank1 > 0) begin
      wait (now >= cfg_load_bank1);
      @(negedge clk);
      load_bank(1);
    end
    if (cfg_load_bank1 >= 0) begin
      wait (now >= cfg_mark_at);
      @(negedge clk);
      if (cfg_ready1 >= 0 && cfg_load_bank1 > 0) mark_bank1(cfg_ready1);
      write_in_use_check();
    end
    if (cfg_reset_kind == 1) dp_reset_scenario();
    if (cfg_reset_kind == 2) rst_scenario();

    wait (done);
    repeat (10) @(negedge clk);
    for (int layer = 0; layer < 3; layer++) begin
      $display("layer %0d: fed %0d sent %0d dropped %0d late %0d", layer, fed[layer],
               out_count[layer], drops[layer], lates[layer]);
      if (cfg_count_drops != 0) begin
        if (fed[layer] != out_count[layer] + drops[layer] + lates[layer])
          $fatal(1, "layer %0d: packets unaccounted for", layer);
      end else begin
        if (drops[layer] != 0) $fatal(1, "layer %0d: %0d packets dropped", layer, drops[layer]);
        if (lates[layer] != cfg_late[layer])
          $fatal(
              1, "layer %0d: %0d late packets, expected %0d", layer, lates[layer], cfg_late[layer]
          );
      end
    end
    if (cfg_count_drops != 0 && drops[0] + drops[1] + drops[2] == 0)
      $fatal(1, "the long stall dropped nothing");
    for (int layer = 0; layer < 3; layer++) begin
      $display("layer %0d: at most %0d places held", layer, peak[layer]);
      if (cfg_drop_layers[layer] && drops[layer] == 0) $fatal(1, "layer %0d: no drop", layer);
      if (peak[layer] < cfg_peak[layer]) begin
        $fatal(1, "layer %0d: at most %0d places held, expected %0d or more", layer, peak[layer],
               cfg_peak[layer]);
      end
    end
    if (event_seen != events) $fatal(1, "%0d of %0d bank events seen", event_seen, events);
    $display("closest packet starts: %0d clocks apart", min_spacing);
    $display("TEST PASSED");
    $finish;
  end

  // cover points
  logic ts_mid_packet_r = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) ts_mid_packet_r <= 1'b0;
    else if (ts_tvalid && ts_tready) ts_mid_packet_r <= !ts_tlast;
  end

  c_stall_drop :
  cover property (@(posedge clk) rst_n && dp_rst_n && !ts_tready && drop != '0);
  c_dp_reset_stalled_mid_packet :
  cover property (@(posedge clk) rst_n && $fell(dp_rst_n) && ts_mid_packet_r && ts_tvalid && !ts_tready);

  // bank decision at each output frame start
  covergroup cg_bank_outcome with function sample (int code);
    outcome: coverpoint code {
      bins kept = {0};
      bins switched = {1};
      bins not_ready = {2};
      bins other_source = {3};
    }
  endgroup

  cg_bank_outcome bank_cover = new;

  always @(posedge clk) begin
    if (rst_n && dp_rst_n && u_dut.u_sender.state_r == u_dut.u_sender.E_FRAME) begin
      if (!u_dut.u_sender.epoch_change) bank_cover.sample(0);
      else if (u_dut.u_sender.inactive_ready) bank_cover.sample(1);
      else if (!bank_ready[u_dut.u_sender.inactive_bank]) bank_cover.sample(2);
      else bank_cover.sample(3);
    end
  end

  zk_reset_cover u_reset_cover (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_dp_rst_n(dp_rst_n),
      .i_traffic (pkt_valid || tbus_req.valid)
  );

endmodule
