`timescale 1ns / 1ps

module tb_zk_demod_wiring;

  import zk_build_pkg::*;
  import zk_pkg::*;

  localparam int WATCHDOG = 300000;
  localparam int APB_WAIT_LIMIT = 70000;
  localparam int RESET_CYCLES = 8;
  localparam int FLOW_CLOCKS = 20000;
  localparam int SPACING_MIN = 24;
  localparam int SPACING_MAX = 40;

  // registers and reset values from doc/interface.rst
  localparam logic [15:0] R_ID = 16'h0000;
  localparam logic [15:0] R_CTRL = 16'h0004;
  localparam logic [15:0] R_STATUS = 16'h0008;
  localparam logic [15:0] R_IRQ_STATUS = 16'h000C;
  localparam logic [15:0] R_FORCE_CTRL = 16'h0020;
  localparam logic [15:0] R_FORCE_LAYER_A = 16'h0030;
  localparam logic [15:0] R_LOCK_HYSTERESIS = 16'h0048;
  localparam logic [15:0] R_PATH_THRESHOLD = 16'h004C;
  localparam logic [15:0] R_TS_START_DELAY = 16'h0050;
  localparam logic [15:0] R_TMCC_INFO = 16'h0080;
  localparam logic [15:0] R_TMCC_CURRENT_A = 16'h0090;
  localparam logic [15:0] R_TABLE = 16'h0200;
  localparam logic [31:0] ID_VALUE = {16'h5A4B, 8'h10, 4'(LAYERS), 3'b000, SMALL_BUILD};
  localparam int STATUS_DP_RUNNING = 8;
  // lock bits and DP_RUNNING; MODE and GI show the search hypothesis of zk_sync
  localparam logic [31:0] STATUS_MASK = 32'h0000_010F;
  localparam logic [31:0] IRQ_PARAM_SWITCH = 32'h0000_0004;
  localparam logic [31:0] IRQ_PARAM_MISMATCH = 32'h0000_0008;
  localparam logic [31:0] FORCE_FRAME_EN = 32'h0000_0004;
  localparam logic [31:0] FORCE_PARAMS_EN = 32'h0000_0008;
  localparam logic [31:0] FORCE_PARTIAL_FLAG = 32'h0001_0000;
  localparam logic [31:0] FORCE_PARTIAL_RX = 32'h0002_0000;
  localparam logic [31:0] INFO_EPOCH = 32'h0000_F000;
  localparam logic [31:0] INFO_PARTIAL = 32'h0000_0020;

  localparam int N_TABLES = 9;
  localparam int TABLE_ED_SEED_ID = 7;
  localparam int TABLE_SLOT_MAP_ID = 8;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic bb_valid;
  logic signed [11:0] bb_i;
  logic signed [11:0] bb_q;
  logic ts_tvalid;
  logic ts_tready;
  logic [7:0] ts_tdata;
  logic ts_tlast;
  logic [2:0] ts_tuser;
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  zk_demod dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_test_mode  (1'b0),
      .i_bb_valid   (bb_valid),
      .i_bb_i       (bb_i),
      .i_bb_q       (bb_q),
      .o_ts_tvalid  (ts_tvalid),
      .i_ts_tready  (ts_tready),
      .o_ts_tdata   (ts_tdata),
      .o_ts_tlast   (ts_tlast),
      .o_ts_tuser   (ts_tuser),
      .i_apb_psel   (psel),
      .i_apb_penable(penable),
      .i_apb_pwrite (pwrite),
      .i_apb_paddr  (paddr),
      .i_apb_pwdata (pwdata),
      .i_apb_pstrb  (pstrb),
      .i_apb_pprot  (pprot),
      .o_apb_prdata (prdata),
      .o_apb_pready (pready),
      .o_apb_pslverr(pslverr),
      .o_irq        (irq)
  );

  // watchdog
  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // recovered samples seen by zk_sync
  int strobes = 0;
  always @(posedge clk) begin
    if (dut.sample_strobe) strobes <= strobes + 1;
  end

  // forced frame timing handed to zk_pilot, only while the datapath runs
  int frame_forces = 0;
  logic [7:0] forced_symbol;
  always @(posedge clk) begin
    if (rst_n && dut.frame_force) begin
      if (!dut.dp_rst_n) $fatal(1, "frame timing forced under DP_RESET at cycle %0d", cycle);
      frame_forces  <= frame_forces + 1;
      forced_symbol <= dut.frame_symbol;
    end
    if (rst_n && dut.commit && !dut.dp_rst_n)
      $fatal(1, "commit pulse under DP_RESET at cycle %0d", cycle);
  end

  // outputs known and idle, every cycle after the first reset edge
  bit check_outputs = 1'b0;
  always @(negedge clk) begin
    if (check_outputs) begin
      if ($isunknown({ts_tvalid, ts_tdata, ts_tlast, ts_tuser, prdata, pready, pslverr, irq}))
        $fatal(1, "unknown value on a top output at cycle %0d", cycle);
      if (ts_tvalid) $fatal(1, "o_ts_tvalid without any packet source at cycle %0d", cycle);
      if (irq) $fatal(1, "o_irq with no interrupt enabled at cycle %0d", cycle);
    end
  end

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output logic err);
    int waited;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    while (!pready) begin
      @(negedge clk);
      waited++;
      if (waited > APB_WAIT_LIMIT) $fatal(1, "apb access to 0x%04x never completed", addr);
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] expected);
    logic [31:0] rdata;
    logic err;
    apb(1'b0, addr, '0, rdata, err);
    if (err) $fatal(1, "read of 0x%04x ended with PSLVERR", addr);
    if (rdata !== expected)
      $fatal(1, "read of 0x%04x gave 0x%08x, expected 0x%08x", addr, rdata, expected);
  endtask

  task automatic read_masked(input logic [15:0] addr, input logic [31:0] mask,
                             input logic [31:0] expected);
    logic [31:0] rdata;
    logic err;
    apb(1'b0, addr, '0, rdata, err);
    if (err) $fatal(1, "read of 0x%04x ended with PSLVERR", addr);
    if ((rdata & mask) !== expected)
      $fatal(
          1,
          "read of 0x%04x gave 0x%08x, expected 0x%08x under mask 0x%08x",
          addr,
          rdata,
          expected,
          mask
      );
  endtask

  task automatic write_ok(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, rdata, err);
    if (err) $fatal(1, "write of 0x%08x to 0x%04x ended with PSLVERR", data, addr);
  endtask

  // reset with a read held in setup, checked in every cycle of the reset
  task automatic reset_with_pending_read();
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = R_ID;
    bb_valid = 1'b0;
    for (int i = 0; i < RESET_CYCLES; i++) begin
      @(negedge clk);
      if (pready !== 1'b0) $fatal(1, "o_apb_pready high during i_rst_n");
      if (ts_tvalid !== 1'b0) $fatal(1, "o_ts_tvalid high during i_rst_n");
      if (irq !== 1'b0) $fatal(1, "o_irq high during i_rst_n");
      if (i == 0) check_outputs = 1'b1;
    end

    // the held read is served from the first cycle after the reset
    rst_n = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    if (pready !== 1'b1) $fatal(1, "read held through reset not completed without wait");
    if (pslverr !== 1'b0 || prdata !== ID_VALUE)
      $fatal(1, "ID after reset 0x%08x err %0b, expected 0x%08x", prdata, pslverr, ID_VALUE);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // a write and then a read of ID back to back, psel held high from one to the other
  task automatic write_then_read_id(input logic [15:0] addr, input logic [31:0] data);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = addr;
    pwdata = data;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    while (!pready) @(negedge clk);
    if (pslverr) $fatal(1, "write of 0x%08x to 0x%04x ended with PSLVERR", data, addr);
    @(negedge clk);
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = R_ID;
    @(negedge clk);
    penable = 1'b1;
    while (!pready) @(negedge clk);
    if (pslverr || prdata !== ID_VALUE)
      $fatal(1, "ID read after the write 0x%08x err %0b, expected 0x%08x", prdata, pslverr,
             ID_VALUE);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // one entry of every table through its window, with the bits of its format
  task automatic table_round_trip(output logic [31:0] slot_entry);
    logic [15:0] index[N_TABLES];
    logic [31:0] mask[N_TABLES];
    logic [31:0] data[N_TABLES];
    logic [31:0] rdata;
    logic err;

    index = '{16'd5, 16'd3, 16'd100, 16'd7, 16'd2, 16'd1, 16'd66, 16'd0, 16'd8202};
    mask  = '{32'h1FF, 32'hFFFF_FFFF, 32'h1, 32'h7F, 32'h7F, 32'h7, 32'h8F, 32'h7FFF, 32'h3};
    for (int t = 0; t < N_TABLES; t++) begin
      data[t] = $urandom;
    end
    // 64QAM branch delays stay within 0 to 120
    data[4][6:0] = 7'($urandom_range(120));
    // DQPSK phase steps are odd
    data[5][0]   = 1'b1;

    for (int t = 0; t < N_TABLES; t++) begin
      write_ok(R_TABLE + 16'(16 * t), {16'd0, index[t]});
      write_ok(R_TABLE + 16'(16 * t) + 16'd4, data[t]);
    end
    for (int t = 0; t < N_TABLES; t++) begin
      write_ok(R_TABLE + 16'(16 * t), {16'd0, index[t]});
      read_expect(R_TABLE + 16'(16 * t) + 16'd4, data[t] & mask[t]);
      // the data access stepped the index
      read_expect(R_TABLE + 16'(16 * t), {16'd0, index[t] + 16'd1});
    end

    // the seed table has one entry, so index 1 is refused by zk_rs
    write_ok(R_TABLE + 16'(16 * TABLE_ED_SEED_ID), 32'd1);
    apb(1'b1, R_TABLE + 16'(16 * TABLE_ED_SEED_ID) + 16'd4, 32'h1234, rdata, err);
    if (!err) $fatal(1, "write past the ED_SEED table completed without PSLVERR");
    write_ok(R_TABLE + 16'(16 * TABLE_ED_SEED_ID), 32'd0);
    read_expect(R_TABLE + 16'(16 * TABLE_ED_SEED_ID) + 16'd4, data[TABLE_ED_SEED_ID] & 32'h7FFF);

    // slot map bank 0 and bank 1 entries are separate
    write_ok(R_TABLE + 16'(16 * TABLE_SLOT_MAP_ID), 32'd10);
    write_ok(R_TABLE + 16'(16 * TABLE_SLOT_MAP_ID) + 16'd4, ~data[TABLE_SLOT_MAP_ID]);
    write_ok(R_TABLE + 16'(16 * TABLE_SLOT_MAP_ID), 32'd8202);
    read_expect(R_TABLE + 16'(16 * TABLE_SLOT_MAP_ID) + 16'd4, data[TABLE_SLOT_MAP_ID] & 32'h3);
    write_ok(R_TABLE + 16'(16 * TABLE_SLOT_MAP_ID), 32'd10);
    read_expect(R_TABLE + 16'(16 * TABLE_SLOT_MAP_ID) + 16'd4, ~data[TABLE_SLOT_MAP_ID] & 32'h3);
    slot_entry = data[TABLE_SLOT_MAP_ID] & 32'h3;
  endtask

  // random samples at random spacing, counting those offered
  task automatic drive_samples(input int clocks, output int offered);
    int gap;
    offered = 0;
    gap = $urandom_range(SPACING_MAX, SPACING_MIN);
    for (int i = 0; i < clocks; i++) begin
      @(negedge clk);
      gap--;
      bb_valid = gap == 0;
      bb_i = 12'($urandom);
      bb_q = 12'($urandom);
      if (gap == 0) begin
        offered++;
        gap = $urandom_range(SPACING_MAX, SPACING_MIN);
      end
    end
    @(negedge clk);
    bb_valid = 1'b0;
  endtask

  // forces committed with CTRL = 0x3 and released later with 0x0, no samples fed
  task automatic commit_dp_reset();
    logic [31:0] layer_words  [3];
    logic [31:0] force_word;
    logic [ 7:0] frame_symbol;

    // parameters only: the switch is made at the release, as no frame timing is held
    if (LAYERS == 1) begin
      layer_words = '{32'h0000_D122, 32'h0000_0077, 32'h0000_0077};
      force_word  = FORCE_PARAMS_EN;
    end else begin
      layer_words = '{32'h0000_1211, 32'h0000_C223, 32'h0000_0077};
      force_word  = FORCE_PARAMS_EN | FORCE_PARTIAL_FLAG | FORCE_PARTIAL_RX;
    end
    for (int layer = 0; layer < 3; layer++)
      write_ok(R_FORCE_LAYER_A + 16'(4 * layer), layer_words[layer]);
    write_ok(R_FORCE_CTRL, force_word);
    write_ok(R_CTRL, 32'h0000_0003);
    repeat ($urandom_range(5, 200)) @(negedge clk);
    read_expect(R_IRQ_STATUS, 32'h0000_0000);
    write_ok(R_CTRL, 32'h0000_0000);
    repeat (20) @(negedge clk);
    read_masked(R_IRQ_STATUS, IRQ_PARAM_SWITCH | IRQ_PARAM_MISMATCH, IRQ_PARAM_SWITCH);
    read_masked(R_TMCC_INFO, INFO_EPOCH | INFO_PARTIAL,
                32'h0000_1000 | ((force_word & FORCE_PARTIAL_FLAG) != 0 ? INFO_PARTIAL : 0));
    for (int layer = 0; layer < 3; layer++)
      read_expect(R_TMCC_CURRENT_A + 16'(4 * layer), layer_words[layer]);
    if (dut.param_sets[dut.epoch[0]].partial_rx !== ((force_word & FORCE_PARTIAL_RX) != 0))
      $fatal(1, "committed PARTIAL_RX not in the published set");
    if (frame_forces != 0) $fatal(1, "frame timing forced without FRAME_EN");
    $display("parameters committed under DP_RESET: switched at the release");

    // frame timing and parameters: forced timing from the release, switch at its boundary
    write_ok(R_IRQ_STATUS, 32'h0000_0FFF);
    frame_symbol   = 8'($urandom_range(1, 203));
    layer_words[0] = (LAYERS == 1) ? 32'h0000_D231 : 32'h0000_1201;
    write_ok(R_FORCE_LAYER_A, layer_words[0]);
    write_ok(R_FORCE_CTRL, FORCE_FRAME_EN | FORCE_PARAMS_EN | {16'd0, frame_symbol, 8'd0});
    write_ok(R_CTRL, 32'h0000_0003);
    repeat ($urandom_range(5, 200)) @(negedge clk);
    if (frame_forces != 0 || dut.frame_valid) $fatal(1, "frame timing forced under DP_RESET");
    write_ok(R_CTRL, 32'h0000_0000);
    repeat (20) @(negedge clk);
    if (frame_forces != 1)
      $fatal(1, "%0d frame timing forces after the release, expected 1", frame_forces);
    if (forced_symbol !== frame_symbol)
      $fatal(1, "forced frame symbol %0d, expected %0d", forced_symbol, frame_symbol);
    if (!dut.frame_valid) $fatal(1, "frame timing not valid after a FRAME_EN commit");
    if (!dut.u_tmcc.u_params.commit_pending_r)
      $fatal(1, "FRAME_EN commit not waiting for the frame boundary");
    read_masked(R_IRQ_STATUS, IRQ_PARAM_SWITCH, 32'h0000_0000);
    read_masked(R_TMCC_INFO, INFO_EPOCH, 32'h0000_0000);
    $display("frame timing committed under DP_RESET: forced at the release");
  endtask

  initial begin
    string test_name;
    int offered;
    int strobes_before;
    logic [31:0] slot_entry;

    rst_n = 1'b0;
    bb_valid = 1'b0;
    bb_i = '0;
    bb_q = '0;
    ts_tready = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "wiring";
    reset_with_pending_read();
    if (test_name == "commit_dp_reset") begin
      commit_dp_reset();
      $display("TEST PASSED");
      $finish;
    end else if (test_name != "wiring") begin
      $fatal(1, "unknown test %s", test_name);
    end
    read_expect(R_CTRL, 32'h0000_0001);
    read_expect(R_LOCK_HYSTERESIS, 32'h0000_4444);
    read_expect(R_PATH_THRESHOLD, 32'h0000_0CD5);
    read_expect(R_TS_START_DELAY, 32'h0000_0010);
    read_masked(R_STATUS, STATUS_MASK, 32'h0000_0000);
    $display("reset values and first access: ok");

    table_round_trip(slot_entry);
    $display("table windows reach every owner: ok");

    // samples are ignored while the datapath is held
    strobes_before = strobes;
    drive_samples(FLOW_CLOCKS / 4, offered);
    if (strobes != strobes_before)
      $fatal(1, "%0d recovered samples under DP_RESET", strobes - strobes_before);

    // release the datapath and let samples flow into zk_sync
    write_ok(R_CTRL, 32'h0000_0000);
    read_masked(R_STATUS, STATUS_MASK, 32'(1) << STATUS_DP_RUNNING);
    strobes_before = strobes;
    drive_samples(FLOW_CLOCKS, offered);
    repeat (100) @(negedge clk);
    if (offered < FLOW_CLOCKS / SPACING_MAX) $fatal(1, "only %0d samples offered", offered);
    if (strobes - strobes_before < offered - 4 || strobes - strobes_before > offered)
      $fatal(1, "%0d samples offered, %0d recovered by zk_sync", offered, strobes - strobes_before);
    $display("datapath running: %0d samples in, %0d recovered", offered, strobes - strobes_before);
    read_expect(R_IRQ_STATUS, 32'h0000_0000);

    // DP_RESET under traffic, released by a write that an access follows at once, then
    // every sample recovered again
    fork
      drive_samples(FLOW_CLOCKS / 2, offered);
      begin
        repeat (FLOW_CLOCKS / 8) @(negedge clk);
        write_ok(R_CTRL, 32'h0000_0001);
        read_masked(R_STATUS, STATUS_MASK, 32'h0000_0000);
        write_then_read_id(R_CTRL, 32'h0000_0000);
      end
    join
    read_masked(R_STATUS, STATUS_MASK, 32'(1) << STATUS_DP_RUNNING);
    // samples of the window above may still be in zk_sync, so it drains before the count
    repeat (100) @(negedge clk);
    strobes_before = strobes;
    drive_samples(FLOW_CLOCKS, offered);
    repeat (100) @(negedge clk);
    if (strobes - strobes_before < offered - 4 || strobes - strobes_before > offered)
      $fatal(1, "after DP_RESET %0d samples offered, %0d recovered", offered,
             strobes - strobes_before);
    $display("DP_RESET under traffic: %0d samples in, %0d recovered after it", offered,
             strobes - strobes_before);

    // reset under traffic, then the whole sequence once more in short
    fork
      drive_samples(FLOW_CLOCKS / 2, offered);
      begin
        repeat (FLOW_CLOCKS / 4) @(negedge clk);
        reset_with_pending_read();
      end
    join
    read_expect(R_CTRL, 32'h0000_0001);
    write_ok(R_TABLE + 16'(16 * TABLE_SLOT_MAP_ID), 32'd8202);
    // table contents survive i_rst_n
    read_expect(R_TABLE + 16'(16 * TABLE_SLOT_MAP_ID) + 16'd4, slot_entry);
    $display("reset under traffic: ok");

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
      .i_traffic (bb_valid || psel)
  );

endmodule
