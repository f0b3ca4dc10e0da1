module tb_zk_tmcc;
  import zk_build_pkg::*;
  import zk_pkg::*;
  import zk_regs_pkg::*;
  import zk_pilot_pkg::*;

  localparam int WATCHDOG = 4_000_000;
  localparam int SETTLE = 80;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  logic dp_rst_n;
  logic gi_lock;
  logic tm_valid;
  logic tm_ready;
  zk_pilot_tm_t tm_item;
  zk_force_t force_set;
  logic commit;
  logic [3:0] sync_tolerance;
  logic [3:0] hyst_frame;
  logic frame_valid;
  logic frame_load;
  logic frame_force;
  logic [7:0] frame_seq;
  logic [7:0] frame_symbol;
  zk_epoch_t epoch;
  zk_param_set_t param_sets[2];
  logic [1:0] switch_source;
  logic [LAYERS_MAX-1:0] layer_restart;
  logic [LAYERS_MAX-1:0] layer_switch;
  logic frame_lock;
  logic param_switch;
  logic param_mismatch;
  logic cfg_tmcc_code;
  zk_tmcc_info_t info;
  logic tmcc_frame_valid;
  logic [TMCC_BITS-1:0] tmcc_frame;
  logic ac_valid;
  zk_symbol_t ac_symbol;
  logic [AC_COUNT_W-1:0] ac_count;
  logic [AC_BITS-1:0] ac_bits;
  zk_tbus_req_t tbus_req;
  zk_tbus_rsp_t tbus_rsp;

  zk_tmcc u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_dp_rst_n        (dp_rst_n),
      .i_test_mode       (1'b0),
      .i_gi_lock         (gi_lock),
      .i_tm_valid        (tm_valid),
      .o_tm_ready        (tm_ready),
      .i_tm_item         (tm_item),
      .i_force           (force_set),
      .i_commit          (commit),
      .i_sync_tolerance  (sync_tolerance),
      .i_hyst_frame      (hyst_frame),
      .o_frame_valid     (frame_valid),
      .o_frame_load      (frame_load),
      .o_frame_force     (frame_force),
      .o_frame_seq       (frame_seq),
      .o_frame_symbol    (frame_symbol),
      .o_epoch           (epoch),
      .o_param_sets      (param_sets),
      .o_switch_source   (switch_source),
      .o_layer_restart   (layer_restart),
      .o_layer_switch    (layer_switch),
      .o_frame_lock      (frame_lock),
      .o_param_switch    (param_switch),
      .o_param_mismatch  (param_mismatch),
      .o_cfg_tmcc_code   (cfg_tmcc_code),
      .o_info            (info),
      .o_tmcc_frame_valid(tmcc_frame_valid),
      .o_tmcc_frame      (tmcc_frame),
      .o_ac_valid        (ac_valid),
      .o_ac_symbol       (ac_symbol),
      .o_ac_count        (ac_count),
      .o_ac_bits         (ac_bits),
      .i_tbus_req        (tbus_req),
      .o_tbus_rsp        (tbus_rsp)
  );

  // watchdog
  int cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG)
      $fatal(
          1,
          "watchdog: %0d cycles, %0d items accepted, %0d symbols checked, valid %0b ready %0b",
          cycles,
          accepted,
          checked,
          tm_valid,
          tm_ready
      );
  end

  // event counters and captures
  int switches = 0;
  int mismatches = 0;
  int code_events = 0;
  int restarts[3] = '{0, 0, 0};
  int flushes[3] = '{0, 0, 0};
  int raw_count = 0;
  logic [TMCC_BITS-1:0] raw_last = '0;
  logic ac_seen = 1'b0;
  logic [AC_COUNT_W-1:0] ac_count_seen;
  logic [AC_BITS-1:0] ac_bits_seen;
  zk_symbol_t ac_symbol_seen;

  logic counting = 1'b0;

  always @(posedge clk) begin
    if (!counting) begin
      // outputs hold random initial values until the first reset edge
    end else begin
      if (param_switch) switches <= switches + 1;
      if (param_mismatch) mismatches <= mismatches + 1;
      if (cfg_tmcc_code) code_events <= code_events + 1;
      for (int layer = 0; layer < 3; layer++) begin
        if (layer_restart[layer]) restarts[layer] <= restarts[layer] + 1;
        if (layer_switch[layer]) flushes[layer] <= flushes[layer] + 1;
      end
      if ((layer_restart != '0 || layer_switch != '0 || param_mismatch || cfg_tmcc_code) &&
          !param_switch) begin
        $fatal(1, "restart or event pulse without a switch");
      end
      if (tmcc_frame_valid) begin
        raw_count <= raw_count + 1;
        raw_last  <= tmcc_frame;
      end
      if (ac_valid) begin
        ac_seen <= 1'b1;
        ac_count_seen <= ac_count;
        ac_bits_seen <= ac_bits;
        ac_symbol_seen <= ac_symbol;
      end
    end
  end

  // index rules of zk_pilot for the symbol field of the items
  logic force_seen = 1'b0;
  logic load_seen = 1'b0;
  logic [7:0] force_index;
  logic [7:0] load_seq;
  logic [7:0] load_index;
  logic [7:0] pilot_index = '0;
  logic [7:0] seq = '0;

  always @(posedge clk) begin
    if (frame_force) begin
      force_seen  <= 1'b1;
      force_index <= frame_symbol;
    end
    if (frame_load) begin
      load_seen  <= 1'b1;
      load_seq   <= frame_seq;
      load_index <= frame_symbol;
    end
  end

  task automatic start_symbol();
    int index;
    if (force_seen) begin
      index = int'(force_index);
    end else if (load_seen && frame_valid) begin
      index = (int'(load_index) + int'(8'(seq - load_seq))) % SYMBOLS_PER_FRAME;
    end else begin
      index = (int'(pilot_index) + 1) % SYMBOLS_PER_FRAME;
    end
    force_seen  = 1'b0;
    load_seen   = 1'b0;
    pilot_index = 8'(index);
  endtask

  int accepted = 0;
  always @(posedge clk) begin
    if (tm_valid && tm_ready) accepted <= accepted + 1;
  end

  task automatic send(input zk_pilot_tm_t item);
    int accepted_before;
    int gap;
    accepted_before = accepted;
    tm_item  <= item;
    tm_valid <= 1'b1;
    @(posedge clk);
    while (accepted == accepted_before) @(posedge clk);
    // valid stays high into the next item when there is no gap
    gap = $urandom_range(0, 2);
    if (gap > 0 || item.last) begin
      tm_valid <= 1'b0;
      tm_item  <= zk_pilot_tm_t'($urandom);
      repeat (gap) @(posedge clk);
    end
  endtask

  task automatic table_access(input logic write, input int index, input int data,
                              input logic expect_err, input int expect_data);
    tbus_req.valid <= 1'b1;
    tbus_req.write <= write;
    tbus_req.table_id <= TABLE_TMCC_CODES;
    tbus_req.index <= 16'(index);
    tbus_req.wdata <= data;
    @(posedge clk);
    while (!tbus_rsp.ack) @(posedge clk);
    if (tbus_rsp.err !== expect_err) $fatal(1, "table index %0d: err %0b", index, tbus_rsp.err);
    if (!write && !expect_err && tbus_rsp.rdata !== expect_data) begin
      $fatal(1, "table index %0d: read %h, expected %h", index, tbus_rsp.rdata, expect_data);
    end
    tbus_req.valid <= 1'b0;
    @(posedge clk);
  endtask

  // expected state after each symbol
  int expect_file;
  int checked = 0;
  int ac_checked = 0;
  int fields_checked = 0;

  task automatic check_symbol(input int position);
    string kind;
    int got_position;
    int lock, valid, exp_epoch, source, countdown;
    int alarm, system;
    int counts[9];
    int exp_raw_count;
    logic [63:0] pub0, pub1, current, next_set;
    logic [TMCC_BITS-1:0] raw;
    int count;
    logic [AC_BITS-1:0] bits;
    forever begin
      void'($fscanf(expect_file, "%s", kind));
      if (kind == "A") begin
        void'($fscanf(expect_file, "%d %d %h", got_position, count, bits));
        if (got_position != position) $fatal(1, "expect file out of step at %0d", position);
        if (!ac_seen || ac_count_seen != AC_COUNT_W'(count) || ac_bits_seen != bits) begin
          $fatal(1, "symbol %0d: AC %0b %0d %h, expected %0d %h", position, ac_seen, ac_count_seen,
                 ac_bits_seen, count, bits);
        end
        if (ac_symbol_seen != pilot_index) $fatal(1, "symbol %0d: AC symbol index", position);
        ac_checked++;
      end else if (kind == "F") begin
        void'($fscanf(expect_file, "%d %d %d", got_position, alarm, system));
        if (got_position != position) $fatal(1, "expect file out of step at %0d", position);
        if (info.alarm !== 1'(alarm) || info.system !== 2'(system)) begin
          $fatal(1, "symbol %0d: alarm %0b system %0d, expected %0d %0d", position, info.alarm,
                 info.system, alarm, system);
        end
        fields_checked++;
      end else if (kind == "E") begin
        void'($fscanf(
            expect_file,
            "%d %d %d %d %h %h %d %h %h %d %d %d %d %d %d %d %d %d %d %d %h",
            got_position,
            lock,
            valid,
            exp_epoch,
            pub0,
            pub1,
            source,
            current,
            next_set,
            countdown,
            counts[0],
            counts[1],
            counts[2],
            counts[3],
            counts[4],
            counts[5],
            counts[6],
            counts[7],
            counts[8],
            exp_raw_count,
            raw
        ));
        if (got_position != position) $fatal(1, "expect file out of step at %0d", position);
        if (frame_lock !== 1'(lock) || frame_valid !== 1'(valid)) begin
          $fatal(1, "symbol %0d: lock %0b valid %0b, expected %0d %0d", position, frame_lock,
                 frame_valid, lock, valid);
        end
        if (epoch !== 4'(exp_epoch) || 64'(param_sets[0]) !== pub0 ||
            64'(param_sets[1]) !== pub1 || switch_source !== 2'(source)) begin
          $fatal(1, "symbol %0d: epoch %0d sets %h %h source %0d, expected %0d %h %h %0d", position,
                 epoch, param_sets[0], param_sets[1], switch_source, exp_epoch, pub0, pub1, source);
        end
        if (64'(info.current) !== current || 64'(info.next) !== next_set ||
            info.countdown !== 4'(countdown) || info.epoch !== epoch) begin
          $fatal(1, "symbol %0d: info current %h next %h countdown %0d, expected %h %h %0d",
                 position, info.current, info.next, info.countdown, current, next_set, countdown);
        end
        if (switches != counts[0] || mismatches != counts[1] || code_events != counts[2] ||
            restarts[0] != counts[3] || restarts[1] != counts[4] || restarts[2] != counts[5] ||
            flushes[0] != counts[6] || flushes[1] != counts[7] || flushes[2] != counts[8]) begin
          $fatal(1, "symbol %0d: events %0d %0d %0d restarts %0d %0d %0d switches %0d %0d %0d, expected %p",
                 position, switches, mismatches, code_events, restarts[0], restarts[1],
                 restarts[2], flushes[0], flushes[1], flushes[2], counts);
        end
        if (raw_count != exp_raw_count || (raw_count > 0 && raw_last !== raw)) begin
          $fatal(1, "symbol %0d: raw frames %0d last %h, expected %0d %h", position, raw_count,
                 raw_last, exp_raw_count, raw);
        end
        checked++;
        return;
      end else begin
        $fatal(1, "expect file: unknown line %s", kind);
      end
    end
  endtask

  initial begin
    int items;
    int tuning;
    string kind;
    int position = 0;
    zk_pilot_tm_t item;
    logic impulse = 1'b0;
    int carrier, coh, dif, re, im, segment, index, data;
    int frame_en, frame_sym, params_en, partial_rx;
    logic [63:0] params;

    rst_n = 1'b0;
    dp_rst_n = 1'b0;
    gi_lock = 1'b1;
    tm_valid = 1'b0;
    tm_item = '0;
    force_set = '0;
    commit = 1'b0;
    tbus_req = '0;
    items = $fopen("items.txt", "r");
    expect_file = $fopen("expect.txt", "r");
    tuning = $fopen("tuning.txt", "r");
    if (items == 0 || expect_file == 0 || tuning == 0) $fatal(1, "input files missing");
    void'($fscanf(tuning, "%d %d", sync_tolerance, hyst_frame));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    counting <= 1'b1;
    @(posedge clk);

    forever begin
      void'($fscanf(items, "%s", kind));
      if (kind == "T") begin
        void'($fscanf(items, "%d %d", index, data));
        table_access(1'b1, index, data, 1'b0, 0);
      end else if (kind == "G") begin
        // read back, outside the table, then refused write while running
        table_access(1'b0, 3, 0, 1'b0, 32'h83);
        table_access(1'b0, 4, 0, 1'b0, 32'h00);
        table_access(1'b0, 8, 0, 1'b1, 0);
        table_access(1'b0, 72, 0, 1'b1, 0);
        table_access(1'b0, 256, 0, 1'b1, 0);
        dp_rst_n <= 1'b1;
        @(posedge clk);
        table_access(1'b1, 3, 0, 1'b1, 0);
        table_access(1'b0, 3, 0, 1'b0, 32'h83);
        if ($test$plusargs("rst_access")) begin
          // i_rst_n with a read offered throughout it and in the first cycle after it
          tbus_req.valid <= 1'b1;
          tbus_req.write <= 1'b0;
          tbus_req.table_id <= TABLE_TMCC_CODES;
          tbus_req.index <= 16'd3;
          rst_n <= 1'b0;
          repeat (7) begin
            @(negedge clk);
            if (tbus_rsp.ack) $fatal(1, "table bus ack while i_rst_n is low");
          end
          @(posedge clk);
          rst_n <= 1'b1;
          @(posedge clk);
          while (!tbus_rsp.ack) @(posedge clk);
          if (tbus_rsp.err || tbus_rsp.rdata !== 32'h83) begin
            $fatal(1, "read after i_rst_n: err %0b data %h, expected 83", tbus_rsp.err,
                   tbus_rsp.rdata);
          end
          tbus_req.valid <= 1'b0;
          @(posedge clk);
          $display("table kept and read in the first cycle after i_rst_n");
        end
      end else if (kind == "S") begin
        void'($fscanf(items, "%d", data));
        impulse = 1'(data);
        start_symbol();
        ac_seen = 1'b0;
      end else if (kind == "I") begin
        void'($fscanf(items, "%d %d %d %d %d %d", carrier, coh, dif, re, im, segment));
        item = '0;
        item.value.re = 16'(re);
        item.value.im = 16'(im);
        item.carrier = 13'(carrier);
        item.code_coh = 2'(coh);
        item.code_dif = 2'(dif);
        item.segment = 4'(segment);
        item.symbol = pilot_index;
        item.seq = seq;
        item.impulse = impulse;
        send(item);
      end else if (kind == "C") begin
        item = '0;
        item.symbol = pilot_index;
        item.seq = seq;
        item.impulse = impulse;
        item.last = 1'b1;
        send(item);
        seq = seq + 8'd1;
        repeat (SETTLE) @(posedge clk);
        check_symbol(position);
        position++;
      end else if (kind == "K") begin
        void'($fscanf(items, "%d %d %d %h %d", frame_en, frame_sym, params_en, params, partial_rx));
        force_set = '0;
        force_set.frame_en = 1'(frame_en);
        force_set.frame_symbol = 8'(frame_sym);
        force_set.params_en = 1'(params_en);
        force_set.params = zk_param_set_t'(params);
        force_set.params.partial_rx = 1'(partial_rx);
        commit <= 1'b1;
        @(posedge clk);
        commit <= 1'b0;
        repeat (4) @(posedge clk);
      end else if (kind == "D") begin
        // datapath reset in the middle of a symbol, zk_pilot restarts its count too
        dp_rst_n <= 1'b0;
        repeat (7) @(posedge clk);
        dp_rst_n <= 1'b1;
        seq = '0;
        pilot_index = '0;
        force_seen = 1'b0;
        load_seen = 1'b0;
      end else if (kind == "R") begin
        // reset of everything in the middle of a symbol, zk_regs drops its commit too
        rst_n <= 1'b0;
        repeat (7) @(posedge clk);
        rst_n <= 1'b1;
        force_set = '0;
        seq = '0;
        pilot_index = '0;
        force_seen = 1'b0;
        load_seen = 1'b0;
      end else if (kind == "L") begin
        void'($fscanf(items, "%d", data));
        gi_lock <= 1'(data);
        repeat (2) @(posedge clk);
      end else if (kind == "U") begin
        void'($fscanf(items, "%d %d", data, index));
        sync_tolerance = 4'(data);
        hyst_frame = 4'(index);
      end else if (kind == "X") begin
        break;
      end else begin
        $fatal(1, "items file: unknown line %s", kind);
      end
    end
    if (checked == 0 || ac_checked == 0) $fatal(1, "nothing checked");
    $display("checked %0d symbols and %0d AC captures, %0d switches, %0d raw frames", checked,
             ac_checked, switches, raw_count);
    if (fields_checked > 0) $display("checked alarm and system after %0d symbols", fields_checked);
    $display("TEST PASSED");
    $finish;
  end

  // cover points
  zk_reset_cover u_reset_cover (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_dp_rst_n(dp_rst_n),
      .i_traffic (tm_valid)
  );

endmodule
