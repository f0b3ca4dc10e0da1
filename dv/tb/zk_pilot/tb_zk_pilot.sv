module tb_zk_pilot;
  import zk_pkg::*;
  import zk_pilot_pkg::*;

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int MAX_EVENTS = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dp_rst_n = 1'b0;
  always #1 clk = !clk;

  // configuration
  int mode_code;
  int frame_valid_cfg;
  int force_symbol;
  int mods[3];
  int segs[3];
  int ready_pct;
  int dp_reset_symbol;
  int hyst_sp;
  int seed;

  zk_param_set_t param_sets[2];
  zk_tbus_req_t tbus_req;
  zk_tbus_rsp_t tbus_rsp;

  logic frame_force;
  logic frame_load = 1'b0;
  logic [7:0] frame_seq = '0;
  logic gi_lock = 1'b1;
  logic fd_in_valid;
  logic fd_in_ready;
  zk_cplx_t fd_in_data;
  zk_tag_t fd_in_tag;
  logic signed [7:0] fd_in_exp;
  logic signed [12:0] fd_in_move;
  logic fd_out_valid;
  logic fd_out_ready;
  zk_cplx_t fd_out_data;
  zk_tag_t fd_out_tag;
  logic signed [7:0] fd_out_exp;
  logic tm_valid;
  logic tm_ready;
  zk_pilot_tm_t tm_item;
  logic offset_valid;
  logic signed [6:0] offset_value;
  logic cfo_valid;
  logic signed [15:0] cfo_value;
  logic sfo_valid;
  logic signed [23:0] sfo_value;
  logic offset_lock;
  logic sp_lock;
  logic busy;

  zk_pilot dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_dp_rst_n    (dp_rst_n),
      .i_test_mode   (1'b0),
      .i_gi_lock     (gi_lock),
      .i_mode        (zk_mode_e'(mode_code)),
      .i_param_sets  (param_sets),
      .i_epoch       ('0),
      .i_frame_valid (frame_valid_cfg != 0),
      .i_frame_load  (frame_load),
      .i_frame_force (frame_force),
      .i_frame_seq   (frame_seq),
      .i_frame_symbol(8'(force_symbol)),
      .i_hyst_offset (4'd4),
      .i_hyst_sp     (4'(hyst_sp)),
      .i_fd_valid    (fd_in_valid),
      .o_fd_ready    (fd_in_ready),
      .i_fd_data     (fd_in_data),
      .i_fd_tag      (fd_in_tag),
      .i_fd_exp      (fd_in_exp),
      .i_fd_move     (fd_in_move),
      .o_fd_valid    (fd_out_valid),
      .i_fd_ready    (fd_out_ready),
      .o_fd_data     (fd_out_data),
      .o_fd_tag      (fd_out_tag),
      .o_fd_exp      (fd_out_exp),
      .o_tm_valid    (tm_valid),
      .i_tm_ready    (tm_ready),
      .o_tm_item     (tm_item),
      .o_offset_valid(offset_valid),
      .o_offset      (offset_value),
      .o_cfo_valid   (cfo_valid),
      .o_cfo         (cfo_value),
      .o_sfo_valid   (sfo_valid),
      .o_sfo         (sfo_value),
      .o_offset_lock (offset_lock),
      .o_sp_lock     (sp_lock),
      .o_busy        (busy),
      .i_tbus_req    (tbus_req),
      .o_tbus_rsp    (tbus_rsp)
  );

  // expected data
  typedef struct {
    int re, im, start, frame, symbol, carrier, segment, kind, layer, impulse, exp;
  } fd_expect_t;
  typedef struct {int re, im, carrier, segment, coh, dif, symbol, seq, impulse, last;} tm_expect_t;

  fd_expect_t fd_expect[$];
  tm_expect_t tm_expect[$];
  int event_expect[3][$];
  int lock_expect[$][2];
  int fd_seen = 0;
  int tm_seen = 0;
  int symbols_seen = 0;
  int events_seen[3] = '{0, 0, 0};
  int failures = 0;
  longint cycle = 0;

  task automatic fail(input string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    failures++;
    if (failures > 10) $fatal(1, "TEST FAILED: too many mismatches");
  endtask

  task automatic read_files();
    int fd;
    int code;
    int count;
    fd = $fopen("config.txt", "r");
    if (fd == 0) $fatal(1, "no config.txt");
    code = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d",
        mode_code,
        frame_valid_cfg,
        force_symbol,
        mods[0],
        segs[0],
        mods[1],
        segs[1],
        mods[2],
        segs[2],
        ready_pct,
        dp_reset_symbol,
        hyst_sp
    );
    if (code != 12) $fatal(1, "config.txt: cannot parse");
    $fclose(fd);

    fd = $fopen("fd_expect.txt", "r");
    if (fd == 0) $fatal(1, "no fd_expect.txt");
    code = $fscanf(fd, "%d", count);
    for (int i = 0; i < count; i++) begin
      fd_expect_t e;
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d",
          e.re,
          e.im,
          e.start,
          e.frame,
          e.symbol,
          e.carrier,
          e.segment,
          e.kind,
          e.layer,
          e.impulse,
          e.exp
      );
      if (code != 11) $fatal(1, "fd_expect.txt: cannot parse line %0d", i);
      fd_expect.push_back(e);
    end
    $fclose(fd);

    fd = $fopen("tm_expect.txt", "r");
    if (fd == 0) $fatal(1, "no tm_expect.txt");
    code = $fscanf(fd, "%d", count);
    for (int i = 0; i < count; i++) begin
      tm_expect_t e;
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d",
          e.re,
          e.im,
          e.carrier,
          e.segment,
          e.coh,
          e.dif,
          e.symbol,
          e.seq,
          e.impulse,
          e.last
      );
      if (code != 10) $fatal(1, "tm_expect.txt: cannot parse line %0d", i);
      tm_expect.push_back(e);
    end
    $fclose(fd);

    fd = $fopen("events.txt", "r");
    if (fd == 0) $fatal(1, "no events.txt");
    code = $fscanf(fd, "%d", count);
    for (int i = 0; i < count; i++) begin
      int kind;
      int value;
      code = $fscanf(fd, "%d %d", kind, value);
      if (code != 2) $fatal(1, "events.txt: cannot parse line %0d", i);
      event_expect[kind].push_back(value);
    end
    $fclose(fd);

    fd = $fopen("locks.txt", "r");
    if (fd == 0) $fatal(1, "no locks.txt");
    code = $fscanf(fd, "%d", count);
    for (int i = 0; i < count; i++) begin
      int a;
      int b;
      code = $fscanf(fd, "%d %d", a, b);
      if (code != 2) $fatal(1, "locks.txt: cannot parse line %0d", i);
      lock_expect.push_back('{a, b});
    end
    $fclose(fd);
  endtask

  // table bus
  task automatic table_access(input logic write, input zk_table_e table_id, input int index,
                              input logic [31:0] wdata, input logic expect_err,
                              output logic [31:0] rdata);
    @(posedge clk);
    tbus_req.valid <= 1'b1;
    tbus_req.write <= write;
    tbus_req.table_id <= table_id;
    tbus_req.index <= 16'(index);
    tbus_req.wdata <= wdata;
    do @(posedge clk); while (!tbus_rsp.ack);
    if (tbus_rsp.err !== expect_err) begin
      fail($sformatf(
           "table %0d index %0d write %0d: err %0b, expected %0b",
           table_id,
           index,
           write,
           tbus_rsp.err,
           expect_err
           ));
    end
    rdata = tbus_rsp.rdata;
    tbus_req.valid <= 1'b0;
  endtask

  int first_pos_index = -1;
  logic [31:0] first_pos_word;
  int ref_check_index = -1;
  logic [31:0] ref_check_bit;

  task automatic load_tables();
    int fd;
    int code;
    int count;
    int table_id;
    int index;
    longint data;
    logic [31:0] rdata;
    fd = $fopen("tables.txt", "r");
    if (fd == 0) $fatal(1, "no tables.txt");
    code = $fscanf(fd, "%d", count);
    for (int i = 0; i < count; i++) begin
      code = $fscanf(fd, "%d %d %d", table_id, index, data);
      if (code != 3) $fatal(1, "tables.txt: cannot parse line %0d", i);
      table_access(1'b1, zk_table_e'(table_id), index, 32'(data), 1'b0, rdata);
      if (table_id == 1 && first_pos_index < 0 && data != 0) begin
        first_pos_index = index;
        first_pos_word  = 32'(data);
      end
      if (table_id == 2 && index % 8192 == 37) begin
        ref_check_index = index;
        ref_check_bit   = 32'(data);
      end
    end
    $fclose(fd);
    // read back
    table_access(1'b0, TABLE_PILOT_POS, first_pos_index, '0, 1'b0, rdata);
    if (rdata !== first_pos_word) fail("PILOT_POS read back");
    table_access(1'b0, TABLE_PILOT_REF, ref_check_index, '0, 1'b0, rdata);
    if (rdata !== ref_check_bit) fail("PILOT_REF read back");
    // outside the tables
    table_access(1'b0, TABLE_PILOT_POS, 4096 * mode_code + 127, '0, 1'b1, rdata);
    table_access(1'b1, TABLE_PILOT_POS, 4096 * 3, 32'h1, 1'b1, rdata);
    table_access(1'b0, TABLE_PILOT_REF, 8192 * 3, '0, 1'b1, rdata);
    table_access(1'b0, TABLE_PILOT_POS, 4096 * mode_code + 13 * 128, '0, 1'b1, rdata);
  endtask

  // input driver
  int dp_reset_fd_count = -1;
  int dp_reset_tm_count = -1;

  task automatic release_datapath();
    logic [31:0] rdata;
    @(posedge clk);
    if ($test$plusargs("write_at_release")) begin
      // the write is taken while the datapath is in reset and meets the release waiting for
      // its RAM, so it must be refused
      tbus_req.valid <= 1'b1;
      tbus_req.write <= 1'b1;
      tbus_req.table_id <= TABLE_PILOT_POS;
      tbus_req.index <= 16'(first_pos_index);
      tbus_req.wdata <= first_pos_word ^ 32'h1;
      @(posedge clk);
      dp_rst_n <= 1'b1;
      do @(posedge clk); while (!tbus_rsp.ack);
      if (tbus_rsp.err !== 1'b1) fail("write across the datapath release was accepted");
      tbus_req.valid <= 1'b0;
      table_access(1'b0, TABLE_PILOT_POS, first_pos_index, '0, 1'b0, rdata);
      if (rdata !== first_pos_word) fail("PILOT_POS changed by the write across the release");
      $display("table write across the datapath release refused");
    end
    dp_rst_n <= 1'b1;
    if (frame_valid_cfg != 0) begin
      @(posedge clk);
      frame_force <= 1'b1;
      @(posedge clk);
      frame_force <= 1'b0;
    end
  endtask

  // a reset while cells flow, with a cell offered in the first cycle after it
  task automatic reset_in_traffic(input bit full);
    dp_rst_n <= 1'b0;
    if (full) rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    if (full) begin
      rst_n <= 1'b1;
      @(posedge clk);
      fd_in_valid <= 1'b0;
      load_tables();
    end
  endtask

  typedef struct {int carrier, re, im, start, impulse, exp, move;} input_row_t;

  task automatic drive_inputs();
    int fd;
    int code;
    int count;
    input_row_t rows[$];
    int window[int];
    int marker = -1;
    bit release_next = 1'b0;
    fd = $fopen("input.txt", "r");
    if (fd == 0) $fatal(1, "no input.txt");
    code = $fscanf(fd, "%d", count);
    for (int i = 0; i < count; i++) begin
      input_row_t row;
      code = $fscanf(fd, "%d %d %d %d %d %d %d", row.carrier, row.re, row.im, row.start,
                     row.impulse, row.exp, row.move);
      if (code != 7) $fatal(1, "input.txt: cannot parse line %0d", i);
      rows.push_back(row);
    end
    $fclose(fd);

    // a reset-in-traffic marker closes the symbol whose cells it cuts short
    for (int i = 0; i < rows.size(); i++) begin
      if (rows[i].carrier == -3 || rows[i].carrier == -4) begin
        int first = i - 1;
        while (first > 0 && !(rows[first].carrier >= 0 && rows[first].start != 0)) first--;
        window[first] = i;
      end
    end

    for (int i = 0; i < rows.size(); i++) begin
      input_row_t row;
      row = rows[i];
      if (row.carrier == -2) begin
        // stage 1 lost between symbols
        fd_in_valid <= 1'b0;
        wait (fd_seen == row.re && tm_seen == row.im);
        repeat (2) @(posedge clk);
        gi_lock <= 1'b0;
        repeat (4) @(posedge clk);
        gi_lock <= 1'b1;
        continue;
      end
      if (row.carrier == -5) begin
        // frame position loaded between symbols: sequence number and index
        fd_in_valid <= 1'b0;
        wait (fd_seen == row.re && tm_seen == row.im);
        @(posedge clk);
        frame_load <= 1'b1;
        frame_seq <= 8'(row.start);
        force_symbol = row.exp;
        @(posedge clk);
        frame_load <= 1'b0;
        continue;
      end
      if (row.carrier == -1) begin
        // datapath reset after the outputs so far have left
        fd_in_valid <= 1'b0;
        wait (fd_seen == row.re && tm_seen == row.im);
        repeat (2) @(posedge clk);
        dp_rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        release_datapath();
        continue;
      end
      if (row.carrier < 0) $fatal(1, "outputs before the reset at input line %0d never left", i);
      if (window.exists(i)) marker = window[i];
      if (release_next) begin
        dp_rst_n <= 1'b1;
        release_next = 1'b0;
      end else begin
        while ($urandom_range(99) >= 70) begin
          fd_in_valid <= 1'b0;
          @(posedge clk);
        end
      end
      fd_in_valid <= 1'b1;
      fd_in_data.re <= 16'(row.re);
      fd_in_data.im <= 16'(row.im);
      fd_in_tag <= '0;
      fd_in_tag.carrier <= 13'(row.carrier);
      fd_in_tag.symbol_start <= row.start[0];
      fd_in_tag.impulse <= row.impulse[0];
      fd_in_exp <= 8'(row.exp);
      fd_in_move <= 13'(row.move);
      do @(posedge clk); while (!fd_in_ready);
      if (marker >= 0 && fd_seen == rows[marker].re && tm_seen == rows[marker].im) begin
        reset_in_traffic(rows[marker].carrier == -4);
        i = marker;
        marker = -1;
        release_next = 1'b1;
      end
    end
    fd_in_valid <= 1'b0;
  endtask

  // table reads held back by the datapath's own reads
  int traffic_reads = 0;
  int port_waits = 0;
  always @(posedge clk) begin
    if (int'(dut.u_tables.state_r) == 1 && !dut.u_tables.granted) port_waits++;
  end

  // output ready
  always_ff @(posedge clk) begin
    fd_out_ready <= ($urandom_range(99) < ready_pct);
    tm_ready <= ($urandom_range(99) < ready_pct);
  end

  // carrier output check
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && dp_rst_n && fd_out_valid && fd_out_ready) begin
      if (fd_seen >= fd_expect.size()) begin
        fail("carrier output beyond the expected count");
      end else begin
        fd_expect_t e;
        e = fd_expect[fd_seen];
        if (int'(fd_out_data.re) != e.re || int'(fd_out_data.im) != e.im ||
            int'(fd_out_tag.symbol_start) != e.start || int'(fd_out_tag.frame_start) != e.frame ||
            int'(fd_out_tag.symbol) != e.symbol || int'(fd_out_tag.carrier) != e.carrier ||
            int'(fd_out_tag.segment) != e.segment || int'(fd_out_tag.kind) != e.kind ||
            int'(fd_out_tag.layer) != e.layer || int'(fd_out_tag.impulse) != e.impulse ||
            int'(fd_out_exp) != e.exp || fd_out_tag.valid !== 1'b1 || fd_out_tag.epoch !== '0) begin
          fail($sformatf(
               "carrier %0d: got %0d %0d start %0d frame %0d sym %0d c %0d seg %0d kind %0d layer %0d imp %0d exp %0d, expected %p",
               fd_seen,
               fd_out_data.re,
               fd_out_data.im,
               fd_out_tag.symbol_start,
               fd_out_tag.frame_start,
               fd_out_tag.symbol,
               fd_out_tag.carrier,
               fd_out_tag.segment,
               fd_out_tag.kind,
               fd_out_tag.layer,
               fd_out_tag.impulse,
               fd_out_exp,
               e
               ));
        end
        if (e.start != 0) begin
          if (symbols_seen >= lock_expect.size()) begin
            fail("more symbols than expected");
          end else if (int'(offset_lock) != lock_expect[symbols_seen][0] ||
                       int'(sp_lock) != lock_expect[symbols_seen][1]) begin
            fail($sformatf(
                 "symbol %0d: locks %0b %0b, expected %0d %0d",
                 symbols_seen,
                 offset_lock,
                 sp_lock,
                 lock_expect[symbols_seen][0],
                 lock_expect[symbols_seen][1]
                 ));
          end
          symbols_seen++;
        end
      end
      fd_seen++;
    end
    if (rst_n && dp_rst_n && tm_valid && tm_ready) begin
      if (tm_seen >= tm_expect.size()) begin
        fail("TMCC output beyond the expected count");
      end else begin
        tm_expect_t e;
        e = tm_expect[tm_seen];
        if (int'(tm_item.value.re) != e.re || int'(tm_item.value.im) != e.im ||
            int'(tm_item.carrier) != e.carrier || int'(tm_item.segment) != e.segment ||
            int'(tm_item.code_coh) != e.coh || int'(tm_item.code_dif) != e.dif ||
            int'(tm_item.symbol) != e.symbol || int'(tm_item.seq) != e.seq ||
            int'(tm_item.impulse) != e.impulse || int'(tm_item.last) != e.last) begin
          fail($sformatf("TMCC item %0d: got %p, expected %p", tm_seen, tm_item, e));
        end
      end
      tm_seen++;
    end
    if (rst_n && dp_rst_n) begin
      if (offset_valid) check_event(0, int'(offset_value));
      if (cfo_valid) check_event(1, int'(cfo_value));
      if (sfo_valid) check_event(2, int'(sfo_value));
    end
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "TEST FAILED: watchdog");
  end

  task automatic check_event(input int kind, input int value);
    if (events_seen[kind] >= event_expect[kind].size()) begin
      fail($sformatf("unexpected event %0d value %0d", kind, value));
    end else if (event_expect[kind][events_seen[kind]] != value) begin
      fail($sformatf(
           "event %0d number %0d: %0d, expected %0d",
           kind,
           events_seen[kind],
           value,
           event_expect[kind][events_seen[kind]]
           ));
    end
    events_seen[kind]++;
  endtask

  initial begin
    logic [31:0] rdata;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    read_files();
    for (int set = 0; set < 2; set++) begin
      param_sets[set] = '0;
      for (int layer = 0; layer < 3; layer++) begin
        param_sets[set].layer[layer].modulation = zk_mod_e'(mods[layer]);
        param_sets[set].layer[layer].rate = RATE_1_2;
        param_sets[set].layer[layer].segments = 4'(segs[layer]);
      end
    end
    tbus_req = '0;
    frame_force = 1'b0;
    fd_in_valid = 1'b0;
    fd_in_tag = '0;
    fd_in_data = '0;
    fd_in_exp = '0;
    fd_in_move = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    load_tables();
    release_datapath();
    // a table write while the datapath runs is refused, a read is served
    table_access(1'b1, TABLE_PILOT_POS, first_pos_index, 32'h0, 1'b1, rdata);
    table_access(1'b0, TABLE_PILOT_POS, first_pos_index, '0, 1'b0, rdata);
    if (rdata !== first_pos_word) fail("PILOT_POS changed by a refused write");
    fork
      drive_inputs();
      begin
        wait (fd_seen == fd_expect.size() && tm_seen == tm_expect.size());
      end
      if ($test$plusargs("read_in_traffic")) begin
        // reads while the datapath reads the same RAMs, each waiting for the port at times
        wait (fd_in_valid);
        while (fd_seen < fd_expect.size() - 2000) begin
          table_access(1'b0, TABLE_PILOT_POS, first_pos_index, '0, 1'b0, rdata);
          if (rdata !== first_pos_word) fail("PILOT_POS read in traffic");
          table_access(1'b0, TABLE_PILOT_REF, ref_check_index, '0, 1'b0, rdata);
          if (rdata !== ref_check_bit) fail("PILOT_REF read in traffic");
          traffic_reads += 2;
          repeat ($urandom_range(40)) @(posedge clk);
        end
      end
    join
    if ($test$plusargs("read_in_traffic")) begin
      $display("%0d table reads in traffic, %0d clocks waiting for the RAM port", traffic_reads,
               port_waits);
      if (traffic_reads == 0 || port_waits == 0) fail("no table read waited for its RAM port");
    end
    repeat (200) @(posedge clk);
    for (int kind = 0; kind < 3; kind++) begin
      if (events_seen[kind] != event_expect[kind].size()) begin
        fail($sformatf(
             "event kind %0d: %0d seen, %0d expected",
             kind,
             events_seen[kind],
             event_expect[kind].size()
             ));
      end
    end
    if (symbols_seen != lock_expect.size()) fail("symbol count");
    if (failures != 0) $fatal(1, "TEST FAILED: %0d mismatches", failures);
    $display("checked %0d carriers, %0d TMCC items, %0d events, %0d symbols in %0d clocks", fd_seen,
             tm_seen, events_seen[0] + events_seen[1] + events_seen[2], symbols_seen, cycle);
    $display("TEST PASSED");
    $finish;
  end

  // cover points
  zk_reset_cover u_reset_cover (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_dp_rst_n(dp_rst_n),
      .i_traffic (fd_in_valid)
  );

endmodule
