`timescale 1ns / 1ps

module tb_zk_regs;

  import zk_build_pkg::*;
  import zk_pkg::*;
  import zk_regs_pkg::*;

  localparam int WATCHDOG = 400000;

  // register map as written in doc/interface.rst
  localparam logic [15:0] R_ID = 16'h0000;
  localparam logic [15:0] R_CTRL = 16'h0004;
  localparam logic [15:0] R_STATUS = 16'h0008;
  localparam logic [15:0] R_IRQ_STATUS = 16'h000C;
  localparam logic [15:0] R_IRQ_ENABLE = 16'h0010;
  localparam logic [15:0] R_SLOT_BANK = 16'h0014;
  localparam logic [15:0] R_FORCE_CTRL = 16'h0020;
  localparam logic [15:0] R_FORCE_LAYER = 16'h0030;
  localparam logic [15:0] R_IMPULSE_THRESHOLD = 16'h0040;
  localparam logic [15:0] R_SYNC_TOLERANCE = 16'h0044;
  localparam logic [15:0] R_LOCK_HYSTERESIS = 16'h0048;
  localparam logic [15:0] R_PATH_THRESHOLD = 16'h004C;
  localparam logic [15:0] R_TS_START_DELAY = 16'h0050;
  localparam logic [15:0] R_CFO = 16'h0060;
  localparam logic [15:0] R_SFO = 16'h0064;
  localparam logic [15:0] R_MER = 16'h0070;
  localparam logic [15:0] R_TMCC_INFO = 16'h0080;
  localparam logic [15:0] R_TMCC_RAW_STATUS = 16'h0084;
  localparam logic [15:0] R_AC_STATUS = 16'h0088;
  localparam logic [15:0] R_TMCC_CURRENT = 16'h0090;
  localparam logic [15:0] R_TMCC_NEXT = 16'h00A0;
  localparam logic [15:0] R_TMCC_RAW = 16'h00C0;
  localparam logic [15:0] R_COUNT = 16'h0100;
  localparam logic [15:0] R_AC_BITS = 16'h0180;
  localparam logic [15:0] R_TABLE = 16'h0200;

  localparam int N_TABLES = 9;
  localparam int N_IRQ = 12;
  localparam int N_TMCC_WORDS = 7;
  localparam int N_AC_WORDS = 10;
  localparam int AC_WIDTH = SEGMENTS * 24;

  typedef enum int {
    KIND_UNMAPPED,
    KIND_RW,
    KIND_LIVE,
    KIND_SPECIAL,
    KIND_TABLE_DATA
  } kind_e;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic psel, penable, pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic pready, pslverr, irq, dp_rst_n;
  zk_tbus_req_t tbus_req;
  zk_tbus_rsp_t tbus_rsp;
  zk_force_t force_set;
  logic commit;
  zk_tuning_t tuning;
  zk_slot_bank_t slot_bank;
  logic slot_switch, slot_switch_bank;
  zk_lock_t lock;
  zk_mode_e sync_mode;
  zk_gi_e   sync_gi;
  logic signed [23:0] cfo, sfo;
  logic [LAYERS-1:0][15:0] mer;
  zk_events_t events;
  zk_layer_events_t layer_events;
  zk_tmcc_info_t tmcc_info;
  logic tmcc_frame_valid;
  logic [203:0] tmcc_frame;
  logic ac_valid;
  zk_symbol_t ac_symbol;
  logic [8:0] ac_count;
  logic [AC_WIDTH-1:0] ac_bits;

  zk_regs u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_test_mode       (1'b0),
      .i_apb_psel        (psel),
      .i_apb_penable     (penable),
      .i_apb_pwrite      (pwrite),
      .i_apb_paddr       (paddr),
      .i_apb_pwdata      (pwdata),
      .i_apb_pstrb       (pstrb),
      .i_apb_pprot       (pprot),
      .o_apb_prdata      (prdata),
      .o_apb_pready      (pready),
      .o_apb_pslverr     (pslverr),
      .o_irq             (irq),
      .o_dp_rst_n        (dp_rst_n),
      .o_tbus_req        (tbus_req),
      .i_tbus_rsp        (tbus_rsp),
      .o_force           (force_set),
      .o_commit          (commit),
      .o_tuning          (tuning),
      .o_slot_bank       (slot_bank),
      .i_slot_switch     (slot_switch),
      .i_slot_switch_bank(slot_switch_bank),
      .i_lock            (lock),
      .i_sync_mode       (sync_mode),
      .i_sync_gi         (sync_gi),
      .i_cfo             (cfo),
      .i_sfo             (sfo),
      .i_mer             (mer),
      .i_events          (events),
      .i_layer_events    (layer_events),
      .i_tmcc_info       (tmcc_info),
      .i_tmcc_frame_valid(tmcc_frame_valid),
      .i_tmcc_frame      (tmcc_frame),
      .i_ac_valid        (ac_valid),
      .i_ac_symbol       (ac_symbol),
      .i_ac_count        (ac_count),
      .i_ac_bits         (ac_bits)
  );

  // saturation is checked on a narrow instance because 2^32 events do not fit a test
  localparam int NARROW_W = 4;
  logic [1:0] narrow_increment, narrow_clear;
  logic [1:0][NARROW_W-1:0] narrow_count;

  zk_regs_counters #(
      .COUNTERS(2),
      .WIDTH   (NARROW_W)
  ) u_narrow (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_increment(narrow_increment),
      .i_clear    (narrow_clear),
      .o_count    (narrow_count)
  );

  string test_name;
  int cycle = 0;
  int checks = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) $fatal(1, "[%0d] %s: %s", cycle, test_name, what);
  endfunction

  // the units behind the commit are in reset while dp_rst_n is low
  always @(negedge clk) begin
    if (rst_n && commit && !dp_rst_n)
      $fatal(1, "[%0d] %s: commit pulse under DP_RESET", cycle, test_name);
  end

  // apb master, driven on the falling edge
  int idle_max = 3;
  bit apb_abort = 1'b0;

  // every task starts and ends just after a falling edge
  task automatic apb_idle(input int cycles);
    repeat (cycles) begin
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'($urandom);
      paddr = 16'($urandom);
      pwdata = $urandom;
      pstrb = 4'($urandom);
      pprot = 3'($urandom);
      @(negedge clk);
    end
  endtask

  task automatic apb_transfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                              input logic [3:0] strobe, output logic [31:0] rdata,
                              output bit error);
    apb_idle($urandom_range(0, idle_max));
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = write ? strobe : 4'b0000;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    while (!pready) begin
      @(negedge clk);
      check(psel && penable && paddr == addr, "apb request changed while waiting");
    end
    rdata = prdata;
    error = pslverr;
    // the transfer completes on the next rising edge
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    @(negedge clk);
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] wdata,
                           input logic [3:0] strobe = 4'hF);
    logic [31:0] rdata;
    bit error;
    apb_transfer(1'b1, addr, wdata, strobe, rdata, error);
    check(!error, $sformatf("write %h got PSLVERR", addr));
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] rdata);
    bit error;
    apb_transfer(1'b0, addr, '0, '0, rdata, error);
    check(!error, $sformatf("read %h got PSLVERR", addr));
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] expected);
    logic [31:0] rdata;
    apb_read(addr, rdata);
    check(rdata === expected, $sformatf("read %h = %h, expected %h", addr, rdata, expected));
  endtask

  task automatic expect_error(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                              input logic [3:0] strobe);
    logic [31:0] rdata;
    bit error;
    apb_transfer(write, addr, wdata, strobe, rdata, error);
    check(error, $sformatf("%s %h expected PSLVERR", write ? "write" : "read", addr));
    if (!write) check(rdata === '0, $sformatf("errored read %h returned %h", addr, rdata));
  endtask

  // waits until the completing cycle of an access to addr, then returns mid-cycle
  task automatic wait_completion(input logic [15:0] addr);
    forever begin
      @(negedge clk);
      #2;
      if (psel && penable && pready && paddr == addr) return;
    end
  endtask

  task automatic wait_setup(input logic [15:0] addr);
    forever begin
      @(negedge clk);
      #2;
      if (psel && !penable && paddr == addr) return;
    end
  endtask

  // table owner model: serves after a random delay, refuses writes to tables in use
  bit [N_TABLES-1:0] in_use = '0;
  int owner_delay_min = 0;
  int owner_delay_max = 30;
  int owner_wait = -1;
  logic [31:0] owner_mem[int];
  typedef struct {
    int          table_id;
    int          index;
    bit          write;
    logic [31:0] wdata;
    bit          refused;
  } owner_access_t;
  owner_access_t owner_log[$];

  function automatic logic [31:0] owner_default(input int table_id, input int index);
    return {4'(table_id), 12'h5A5, 16'(index)} ^ 32'h0F0F_3C3C;
  endfunction

  function automatic bit owner_refuses(input int table_id, input int index);
    if (!dp_rst_n || !in_use[table_id]) return 1'b0;
    // the inactive slot-map bank stays writable while running
    if (table_id == 8 && (index >> 13) != int'(slot_bank.active)) return 1'b0;
    return 1'b1;
  endfunction

  always @(negedge clk) begin
    tbus_rsp = TBUS_RSP_IDLE;
    tbus_rsp.rdata = 32'($urandom);
    if (!rst_n) begin
      owner_wait = -1;
    end else if (tbus_req.valid) begin
      if (owner_wait < 0) owner_wait = $urandom_range(owner_delay_min, owner_delay_max);
      if (owner_wait == 0) begin
        owner_access_t entry;
        entry.table_id = int'(tbus_req.table_id);
        entry.index = int'(tbus_req.index);
        entry.write = tbus_req.write;
        entry.wdata = tbus_req.wdata;
        entry.refused = tbus_req.write && owner_refuses(entry.table_id, entry.index);
        owner_log.push_back(entry);
        tbus_rsp.ack = 1'b1;
        tbus_rsp.err = entry.refused;
        if (tbus_req.write) begin
          if (!entry.refused) owner_mem[entry.table_id*65536+entry.index] = tbus_req.wdata;
        end else if (owner_mem.exists(entry.table_id * 65536 + entry.index)) begin
          tbus_rsp.rdata = owner_mem[entry.table_id*65536+entry.index];
        end else begin
          tbus_rsp.rdata = owner_default(entry.table_id, entry.index);
        end
        owner_wait = -1;
      end else begin
        owner_wait--;
      end
    end else begin
      owner_wait = -1;
    end
  end

  function automatic logic [31:0] owner_value(input int table_id, input int index);
    if (owner_mem.exists(table_id * 65536 + index)) return owner_mem[table_id*65536+index];
    return owner_default(table_id, index);
  endfunction

  // unit inputs
  task automatic drive_inputs_quiet();
    slot_switch = 1'b0;
    slot_switch_bank = 1'b0;
    lock = '0;
    sync_mode = MODE_1;
    sync_gi = GI_1_4;
    cfo = '0;
    sfo = '0;
    mer = '0;
    events = '0;
    layer_events = '0;
    tmcc_info = '0;
    tmcc_frame_valid = 1'b0;
    tmcc_frame = '0;
    ac_valid = 1'b0;
    ac_symbol = '0;
    ac_count = '0;
    ac_bits = '0;
    narrow_increment = '0;
    narrow_clear = '0;
  endtask

  task automatic randomize_live_inputs();
    lock = 4'($urandom);
    sync_mode = zk_mode_e'($urandom_range(0, 2));
    sync_gi = zk_gi_e'($urandom_range(0, 3));
    cfo = 24'($urandom);
    sfo = 24'($urandom);
    for (int layer = 0; layer < LAYERS; layer++) mer[layer] = 16'($urandom);
    tmcc_info = {$urandom, $urandom, $urandom};
  endtask

  task automatic reset_dut(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // spec model of the read/write registers
  typedef struct {
    logic [15:0] addr;
    logic [31:0] mask;
    logic [31:0] reset;
  } rw_reg_t;
  rw_reg_t rw_regs[$];
  logic [31:0] rw_value[logic [15:0]];

  function automatic void build_rw_model();
    rw_regs = {};
    rw_regs.push_back('{R_IRQ_ENABLE, 32'h0000_0FFF, 32'h0});
    rw_regs.push_back('{R_FORCE_CTRL, 32'h0003_FFFF, 32'h0});
    for (int layer = 0; layer < 3; layer++) begin
      rw_regs.push_back('{R_FORCE_LAYER + 16'(4 * layer), 32'h0000_F377, 32'h0});
    end
    rw_regs.push_back('{R_IMPULSE_THRESHOLD, 32'h0000_00FF, 32'h80});
    rw_regs.push_back('{R_SYNC_TOLERANCE, 32'h0000_000F, 32'h2});
    rw_regs.push_back('{R_LOCK_HYSTERESIS, 32'h0000_FFFF, 32'h4444});
    rw_regs.push_back('{R_PATH_THRESHOLD, 32'h0000_FFFF, 32'd3285});
    rw_regs.push_back('{R_TS_START_DELAY, 32'h0000_00FF, 32'd16});
    for (int table_id = 0; table_id < N_TABLES; table_id++) begin
      rw_regs.push_back('{R_TABLE + 16'(16 * table_id), 32'h0000_FFFF, 32'h0});
    end
    rw_value.delete();
    foreach (rw_regs[i]) rw_value[rw_regs[i].addr] = rw_regs[i].reset;
  endfunction

  function automatic logic [31:0] lanes(input logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  function automatic void model_write(input logic [15:0] addr, input logic [31:0] wdata,
                                      input logic [3:0] strobe);
    foreach (rw_regs[i]) begin
      if (rw_regs[i].addr == addr) begin
        logic [31:0] update = rw_regs[i].mask & lanes(strobe);
        rw_value[addr] = (rw_value[addr] & ~update) | (wdata & update);
      end
    end
  endfunction

  task automatic check_rw_model();
    foreach (rw_regs[i]) expect_read(rw_regs[i].addr, rw_value[rw_regs[i].addr]);
  endtask

  // expected images of the read-only registers
  function automatic logic [31:0] layer_image(input zk_layer_param_t layer);
    return 32'(layer.modulation) | (32'(layer.rate) << 4) | (32'(layer.interleave) << 8) |
        (32'(layer.segments) << 12);
  endfunction

  function automatic logic [31:0] live_expected(input logic [15:0] addr);
    if (addr == R_STATUS) begin
      return {
        23'd0, dp_rst_n, 2'(sync_gi), 2'(sync_mode), lock.frame, lock.sp, lock.offset, lock.gi
      };
    end
    if (addr == R_CFO) return 32'(signed'(cfo));
    if (addr == R_SFO) return 32'(signed'(sfo));
    for (int layer = 0; layer < 3; layer++) begin
      if (addr == R_MER + 16'(4 * layer)) return (layer < LAYERS) ? 32'(mer[layer]) : 32'h0;
      if (addr == R_TMCC_CURRENT + 16'(4 * layer))
        return layer_image(tmcc_info.current.layer[layer]);
      if (addr == R_TMCC_NEXT + 16'(4 * layer)) return layer_image(tmcc_info.next.layer[layer]);
    end
    if (addr == R_TMCC_INFO) begin
      return 32'(tmcc_info.countdown) | (32'(tmcc_info.alarm) << 4) |
          (32'(tmcc_info.current.partial) << 5) | (32'(tmcc_info.next.partial) << 6) |
          (32'(tmcc_info.system) << 8) | (32'(tmcc_info.epoch) << 12);
    end
    $fatal(1, "no live image for %h", addr);
    return '0;
  endfunction

  // classification of every word address of the first 1 KB
  function automatic kind_e address_kind(input logic [15:0] addr);
    if (addr == R_ID || addr == R_CTRL || addr == R_IRQ_STATUS || addr == R_SLOT_BANK ||
        addr == R_TMCC_RAW_STATUS || addr == R_AC_STATUS)
      return KIND_SPECIAL;
    if (addr == R_STATUS || addr == R_CFO || addr == R_SFO || addr == R_TMCC_INFO) return KIND_LIVE;
    for (int layer = 0; layer < 3; layer++) begin
      if (addr == R_MER + 16'(4 * layer) || addr == R_TMCC_CURRENT + 16'(4 * layer) ||
          addr == R_TMCC_NEXT + 16'(4 * layer))
        return KIND_LIVE;
      for (int kind = 0; kind < 4; kind++) begin
        if (addr == R_COUNT + 16'(16 * layer + 4 * kind)) return KIND_SPECIAL;
      end
    end
    for (int word = 0; word < N_TMCC_WORDS; word++) begin
      if (addr == R_TMCC_RAW + 16'(4 * word)) return KIND_SPECIAL;
    end
    for (int word = 0; word < N_AC_WORDS; word++) begin
      if (addr == R_AC_BITS + 16'(4 * word)) return KIND_SPECIAL;
    end
    for (int table_id = 0; table_id < N_TABLES; table_id++) begin
      if (addr == R_TABLE + 16'(16 * table_id + 4)) return KIND_TABLE_DATA;
    end
    foreach (rw_regs[i]) if (rw_regs[i].addr == addr) return KIND_RW;
    return KIND_UNMAPPED;
  endfunction

  localparam logic [31:0] ID_VALUE = {16'h5A4B, 8'h10, 4'(LAYERS), 3'd0, SMALL_BUILD};

  // every register after i_rst_n, with quiet unit inputs
  task automatic check_reset_values();
    for (int word = 0; word < 256; word++) begin
      logic [15:0] addr = 16'(4 * word);
      case (address_kind(
          addr
      ))
        KIND_RW: expect_read(addr, rw_value[addr]);
        KIND_LIVE: expect_read(addr, live_expected(addr));
        KIND_SPECIAL: begin
          if (addr == R_ID) expect_read(addr, ID_VALUE);
          else if (addr == R_CTRL) expect_read(addr, 32'h1);
          else expect_read(addr, 32'h0);
        end
        KIND_UNMAPPED: expect_error(1'b0, addr, '0, '0);
        default: ;
      endcase
    end
  endtask

  task automatic test_reset_values();
    check_reset_values();
    check(force_set == '0 && !commit, "force outputs not at reset");
    check(
        tuning.impulse_threshold == 8'h80 && tuning.sync_tolerance == 4'd2
          && tuning.lock_hysteresis == 16'h4444 && tuning.path_threshold == 16'd3285
          && tuning.ts_start_delay == 8'd16,
        "tuning outputs not at reset");
    check(!dp_rst_n && !irq && slot_bank == '0 && !tbus_req.valid, "control outputs not at reset");
    // the top of the address space is unmapped too
    expect_error(1'b0, 16'hFFFC, '0, '0);
    expect_error(1'b0, 16'h8000, '0, '0);
  endtask

  task automatic test_register_random();
    for (int step = 0; step < 3000; step++) begin
      int pick = $urandom_range(0, 9);
      if (pick < 6) begin
        rw_reg_t target = rw_regs[$urandom_range(0, rw_regs.size()-1)];
        logic [31:0] data = $urandom;
        logic [3:0] strobe = 4'($urandom);
        apb_write(target.addr + 16'($urandom_range(0, 3)), data, strobe);
        model_write(target.addr, data, strobe);
      end else if (pick < 8) begin
        rw_reg_t target = rw_regs[$urandom_range(0, rw_regs.size()-1)];
        expect_read(target.addr, rw_value[target.addr]);
      end else begin
        logic [15:0] addr;
        randomize_live_inputs();
        case ($urandom_range(
            0, 4
        ))
          0: addr = R_STATUS;
          1: addr = R_CFO;
          2: addr = R_SFO;
          3: addr = R_TMCC_INFO;
          default:
          addr = ($urandom_range(0, 1) ? R_TMCC_CURRENT : R_TMCC_NEXT) +
              16'(4 * $urandom_range(0, 2));
        endcase
        expect_read(addr, live_expected(addr));
        addr = R_MER + 16'(4 * $urandom_range(0, 2));
        expect_read(addr, live_expected(addr));
      end
    end
    check_rw_model();
    check(
        tuning.impulse_threshold == rw_value[R_IMPULSE_THRESHOLD][7:0]
          && tuning.sync_tolerance == rw_value[R_SYNC_TOLERANCE][3:0]
          && tuning.lock_hysteresis == rw_value[R_LOCK_HYSTERESIS][15:0]
          && tuning.path_threshold == rw_value[R_PATH_THRESHOLD][15:0]
          && tuning.ts_start_delay == rw_value[R_TS_START_DELAY][7:0],
        "tuning outputs");
  endtask

  task automatic test_strobes();
    // one lane at a time
    apb_write(R_FORCE_CTRL, 32'h0000_0000);
    apb_write(R_FORCE_CTRL, 32'hFFFF_FFFF, 4'b0001);
    expect_read(R_FORCE_CTRL, 32'h0000_00FF);
    apb_write(R_FORCE_CTRL, 32'hFFFF_FFFF, 4'b0100);
    expect_read(R_FORCE_CTRL, 32'h0003_00FF);
    apb_write(R_FORCE_CTRL, 32'h0000_0000, 4'b0001);
    expect_read(R_FORCE_CTRL, 32'h0003_0000);
    apb_write(R_FORCE_CTRL, 32'hFFFF_FFFF, 4'b0010);
    expect_read(R_FORCE_CTRL, 32'h0003_FF00);
    apb_write(R_LOCK_HYSTERESIS, 32'h0000_ABCD, 4'b0010);
    expect_read(R_LOCK_HYSTERESIS, 32'h0000_AB44);
    // no lanes, no effect
    apb_write(R_PATH_THRESHOLD, 32'h0000_1234, 4'b0000);
    expect_read(R_PATH_THRESHOLD, 32'd3285);
    apb_write(R_CTRL, 32'h0000_0000, 4'b1110);
    expect_read(R_CTRL, 32'h1);
    check(!dp_rst_n, "DP_RESET released by a write without lane 0");
    // a W1C write clears only bits in its own lanes
    events.symbol_overrun = 1'b1;
    @(negedge clk);
    events.symbol_overrun = 1'b0;
    expect_read(R_IRQ_STATUS, 32'h10);
    apb_write(R_IRQ_STATUS, 32'hFFFF_FFFF, 4'b1110);
    expect_read(R_IRQ_STATUS, 32'h10);
    apb_write(R_IRQ_STATUS, 32'h0000_0010, 4'b0001);
    expect_read(R_IRQ_STATUS, 32'h0);
    // a table index takes lanes too
    apb_write(R_TABLE + 16'h10, 32'h0000_5678, 4'b0010);
    expect_read(R_TABLE + 16'h10, 32'h0000_5600);
    // a table write needs all lanes, and is answered with PSLVERR without reaching the owner
    owner_log.delete();
    expect_error(1'b1, R_TABLE + 16'h14, 32'hDEAD_BEEF, 4'b0111);
    check(owner_log.size() == 0, "partial-strobe table write reached the owner");
    expect_read(R_TABLE + 16'h10, 32'h0000_5601);
    // counters clear on a write with any lane
    layer_events.ts_late[0] = 1'b1;
    @(negedge clk);
    layer_events.ts_late[0] = 1'b0;
    expect_read(R_COUNT + 16'hC, 32'd1);
    apb_write(R_COUNT + 16'hC, 32'h0, 4'b0000);
    expect_read(R_COUNT + 16'hC, 32'd1);
    apb_write(R_COUNT + 16'hC, 32'h0, 4'b1000);
    expect_read(R_COUNT + 16'hC, 32'd0);
  endtask

  task automatic test_slave_errors();
    // unmapped writes have no effect anywhere
    for (int step = 0; step < 200; step++) begin
      logic [15:0] addr;
      do addr = 16'($urandom); while (address_kind({addr[15:2], 2'b00}) != KIND_UNMAPPED);
      expect_error(1'b1, addr, $urandom, 4'($urandom));
      expect_error(1'b0, addr, '0, '0);
    end
    check_reset_values();
    // writes to read-only registers are ignored without error
    apb_write(R_ID, 32'hFFFF_FFFF);
    apb_write(R_STATUS, 32'hFFFF_FFFF);
    apb_write(R_TMCC_RAW + 16'h4, 32'hFFFF_FFFF);
    expect_read(R_ID, ID_VALUE);
    expect_read(R_STATUS, live_expected(R_STATUS));
    expect_read(R_TMCC_RAW + 16'h4, 32'h0);
    // byte offsets inside a word select the word
    apb_write(R_SYNC_TOLERANCE + 16'h3, 32'h0000_0007);
    expect_read(R_SYNC_TOLERANCE + 16'h1, 32'h7);
    // owner refusal while running
    apb_write(R_CTRL, 32'h0);
    in_use = '1;
    owner_log.delete();
    apb_write(R_TABLE + 16'h30, 32'd17);
    expect_error(1'b1, R_TABLE + 16'h34, 32'h0000_0055, 4'hF);
    check(owner_log.size() == 1 && owner_log[0].refused && owner_log[0].index == 17,
          "refused write not seen by the owner");
    check(!owner_mem.exists(3 * 65536 + 17), "refused write changed the table");
    expect_read(R_TABLE + 16'h30, 32'd18);
    // reads of a table in use still complete
    expect_read(R_TABLE + 16'h34, owner_value(3, 18));
    apb_write(R_CTRL, 32'h1);
    in_use = '0;
  endtask

  // one pulse on the unit input behind an interrupt bit
  task automatic pulse_event(input int bit_index);
    case (bit_index)
      2: events.param_switch = 1'b1;
      3: events.param_mismatch = 1'b1;
      4: events.symbol_overrun = 1'b1;
      5: tmcc_frame_valid = 1'b1;
      6: ac_valid = 1'b1;
      7: layer_events.ts_dropped[$urandom_range(0, LAYERS-1)] = 1'b1;
      8: events.cfg_tmcc_code = 1'b1;
      9: events.cfg_tdi_region = 1'b1;
      10: events.cfg_slot_bank = 1'b1;
      default: $fatal(1, "no pulse for bit %0d", bit_index);
    endcase
    @(negedge clk);
    events = '0;
    tmcc_frame_valid = 1'b0;
    ac_valid = 1'b0;
    layer_events = '0;
  endtask

  task automatic release_captures();
    apb_write(R_TMCC_RAW_STATUS, 32'h3);
    apb_write(R_AC_STATUS, 32'h3);
  endtask

  task automatic test_interrupts();
    logic [31:0] rdata;
    apb_write(R_CTRL, 32'h0);
    repeat (3) @(negedge clk);
    // every pulse-driven bit, with and without its enable
    for (int bit_index = 2; bit_index <= 10; bit_index++) begin
      apb_write(R_IRQ_ENABLE, 32'h0);
      pulse_event(bit_index);
      repeat (2) @(negedge clk);
      check(!irq, $sformatf("irq without enable, bit %0d", bit_index));
      expect_read(R_IRQ_STATUS, 32'(1) << bit_index);
      apb_write(R_IRQ_ENABLE, 32'(1) << bit_index);
      @(negedge clk);
      check(irq, $sformatf("irq missing, bit %0d", bit_index));
      apb_write(R_IRQ_ENABLE, ~(32'(1) << bit_index));
      @(negedge clk);
      check(!irq, $sformatf("irq with bit %0d disabled", bit_index));
      apb_write(R_IRQ_ENABLE, 32'hFFF);
      apb_write(R_IRQ_STATUS, 32'(1) << bit_index);
      @(negedge clk);
      check(!irq, $sformatf("irq after clear, bit %0d", bit_index));
      expect_read(R_IRQ_STATUS, 32'h0);
      release_captures();
      expect_read(R_IRQ_STATUS, 32'h0);
    end

    // lock edges while running
    lock = 4'b1111;
    repeat (3) @(negedge clk);
    expect_read(R_IRQ_STATUS, 32'h1);
    lock.sp = 1'b0;
    repeat (2) @(negedge clk);
    expect_read(R_IRQ_STATUS, 32'h3);
    apb_write(R_IRQ_STATUS, 32'h3);
    check(!irq, "irq after lock bits cleared");

    // an event in the clearing cycle stays set, one before is cleared, one after is set
    for (int offset = -1; offset <= 1; offset++) begin
      events.symbol_overrun = 1'b1;
      @(negedge clk);
      events.symbol_overrun = 1'b0;
      fork
        apb_write(R_IRQ_STATUS, 32'h10);
        begin
          wait_completion(R_IRQ_STATUS);
          if (offset == 0) begin
            events.symbol_overrun = 1'b1;
            @(negedge clk);
            events.symbol_overrun = 1'b0;
          end else if (offset == 1) begin
            @(negedge clk);
            events.symbol_overrun = 1'b1;
            @(negedge clk);
            events.symbol_overrun = 1'b0;
          end
        end
      join
      repeat (2) @(negedge clk);
      expect_read(R_IRQ_STATUS, offset >= 0 ? 32'h10 : 32'h0);
      check(irq == (offset >= 0), "irq level after event meeting clear");
      apb_write(R_IRQ_STATUS, 32'h10);
    end
    // event in the cycle before the clear completes is cleared with it
    fork
      apb_write(R_IRQ_STATUS, 32'h10);
      begin
        wait_setup(R_IRQ_STATUS);
        events.symbol_overrun = 1'b1;
        @(negedge clk);
        events.symbol_overrun = 1'b0;
      end
    join
    apb_read(R_IRQ_STATUS, rdata);
    check(rdata == 32'h0, "event a cycle before the clear survived it");

    // lock loss under DP_RESET raises nothing
    lock = 4'b1111;
    repeat (3) @(negedge clk);
    apb_write(R_IRQ_STATUS, 32'hFFF);
    apb_write(R_CTRL, 32'h1);
    @(negedge clk);
    lock = 4'b0000;
    repeat (3) @(negedge clk);
    apb_write(R_CTRL, 32'h0);
    repeat (3) @(negedge clk);
    expect_read(R_IRQ_STATUS, 32'h0);
    check(!irq, "irq from lock loss under DP_RESET");
  endtask

  task automatic test_commit();
    zk_force_t expected;
    logic [31:0] force_word = 32'h0002_CB2F;
    logic [31:0] layer_words[3] = '{32'h0000_D213, 32'h0000_1041, 32'h0000_3307};
    apb_write(R_FORCE_CTRL, force_word);
    for (int layer = 0; layer < 3; layer++)
      apb_write(R_FORCE_LAYER + 16'(4 * layer), layer_words[layer]);
    repeat (2) @(negedge clk);
    check(force_set == '0 && !commit, "shadow write reached the committed set");
    expect_read(R_FORCE_CTRL, force_word);

    // committed image from the field table
    expected = '0;
    expected.mode_en = force_word[0];
    expected.gi_en = force_word[1];
    expected.frame_en = force_word[2];
    expected.params_en = force_word[3];
    expected.mode = zk_mode_e'(force_word[5:4]);
    expected.gi = zk_gi_e'(force_word[7:6]);
    expected.frame_symbol = force_word[15:8];
    expected.params.partial = force_word[16];
    expected.params.partial_rx = force_word[17];
    for (int layer = 0; layer < 3; layer++) begin
      expected.params.layer[layer].modulation = zk_mod_e'(layer_words[layer][2:0]);
      expected.params.layer[layer].rate = zk_rate_e'(layer_words[layer][6:4]);
      expected.params.layer[layer].interleave = layer_words[layer][9:8];
      expected.params.layer[layer].segments = layer_words[layer][15:12];
    end

    // under DP_RESET the set is committed at once and the pulse waits for the release
    fork
      apb_write(R_CTRL, 32'h3);
      begin
        wait_completion(R_CTRL);
        @(negedge clk);
        check(!commit && force_set == expected, "commit pulse under DP_RESET or set wrong");
        @(negedge clk);
        check(!commit && force_set == expected, "commit pulse under DP_RESET");
      end
    join
    expect_read(R_CTRL, 32'h1);
    check(!dp_rst_n, "DP_RESET changed by the commit write");

    // a later shadow write waits for the next commit
    apb_write(R_FORCE_LAYER, 32'h0);
    repeat (2) @(negedge clk);
    check(force_set == expected, "committed set followed the shadow");
    apb_write(R_CTRL, 32'h2, 4'b0010);
    repeat (2) @(negedge clk);
    check(force_set == expected, "commit without lane 0 took effect");
    fork
      apb_write(R_CTRL, 32'h2);
      begin
        int pulses = 0;
        repeat (12) begin
          @(negedge clk);
          pulses += int'(commit);
        end
        check(pulses == 1, $sformatf("%0d commit pulses", pulses));
      end
    join
    expected.params.layer[0] = '0;
    check(force_set == expected, "second commit");
    check(dp_rst_n, "DP_RESET not released by writing 0 with the commit");
  endtask

  // a commit written under DP_RESET gives its pulse in the first cycle the datapath runs
  task automatic release_expect_commit(input logic [31:0] ctrl_word, input zk_force_t expected);
    int pulses = 0;
    fork
      apb_write(R_CTRL, ctrl_word);
      begin
        wait_completion(R_CTRL);
        @(negedge clk);
        check(dp_rst_n && commit, "no commit pulse in the first cycle after the release");
        check(force_set == expected, "committed set changed before the release");
        repeat (20) begin
          @(negedge clk);
          pulses += int'(commit);
        end
        check(pulses == 0, $sformatf("%0d more commit pulses after the release", pulses));
      end
    join
  endtask

  task automatic test_commit_dp_reset();
    zk_force_t expected;
    logic [31:0] force_word;
    logic [31:0] layer_word;
    for (int round = 0; round < 12; round++) begin
      apb_write(R_CTRL, 32'h1);
      expected   = '0;
      force_word = $urandom & 32'h0003_FFFF;
      apb_write(R_FORCE_CTRL, force_word);
      expected.mode_en = force_word[0];
      expected.gi_en = force_word[1];
      expected.frame_en = force_word[2];
      expected.params_en = force_word[3];
      expected.mode = zk_mode_e'(force_word[5:4]);
      expected.gi = zk_gi_e'(force_word[7:6]);
      expected.frame_symbol = force_word[15:8];
      expected.params.partial = force_word[16];
      expected.params.partial_rx = force_word[17];
      for (int layer = 0; layer < 3; layer++) begin
        layer_word = $urandom & 32'h0000_F377;
        apb_write(R_FORCE_LAYER + 16'(4 * layer), layer_word);
        expected.params.layer[layer] = word_layer(layer_word);
      end

      // commit with DP_RESET kept, then a wait, a second commit or a plain DP_RESET write
      apb_write(R_CTRL, 32'h3);
      case (round % 3)
        1: apb_write(R_CTRL, 32'h3);
        2: apb_write(R_CTRL, 32'h1);
        default: ;
      endcase
      apb_idle($urandom_range(5, 200));
      check(!dp_rst_n, "DP_RESET released by a commit with DP_RESET set");
      check(force_set == expected, "committed set not taken at the commit write");

      // released by 0x0, or by 0x2 with a second commit folded into the same pulse
      release_expect_commit((round % 4 == 3) ? 32'h2 : 32'h0, expected);
    end

    // a commit held under DP_RESET is dropped by i_rst_n
    apb_write(R_CTRL, 32'h3);
    reset_dut(5);
    @(negedge clk);
    begin
      int pulses = 0;
      fork
        apb_write(R_CTRL, 32'h0);
        repeat (30) begin
          @(negedge clk);
          pulses += int'(commit);
        end
      join
      check(pulses == 0, "commit held under DP_RESET survived i_rst_n");
    end
  endtask

  // one table access through the window, checked against the owner's log
  task automatic table_access(input int table_id, input bit write);
    logic [31:0] rdata, wdata;
    bit error;
    int index;
    logic [31:0] index_word;
    apb_read(R_TABLE + 16'(16 * table_id), index_word);
    index = int'(index_word);
    wdata = $urandom;
    owner_log.delete();
    apb_transfer(write, R_TABLE + 16'(16 * table_id + 4), wdata, 4'hF, rdata, error);
    check(owner_log.size() == 1, "table access not seen once by the owner");
    check(
        owner_log[0].table_id == table_id && owner_log[0].index == index &&
          owner_log[0].write == write,
        "table request fields");
    if (write) begin
      check(owner_log[0].wdata == wdata, "table write data");
      check(error == owner_log[0].refused, "PSLVERR differs from the owner's answer");
    end else begin
      check(!error && rdata == owner_value(table_id, index), "table read data");
    end
    rw_value[R_TABLE+16'(16*table_id)] = 32'((index + 1) % 65536);
    expect_read(R_TABLE + 16'(16 * table_id), 32'((index + 1) % 65536));
  endtask

  task automatic test_tables();
    int reference[int];
    // fill and read back every window with random owner delays
    for (int step = 0; step < 400; step++) begin
      int table_id = $urandom_range(0, N_TABLES - 1);
      if ($urandom_range(0, 3) == 0) begin
        apb_write(R_TABLE + 16'(16 * table_id), 32'($urandom_range(0, 16383)));
      end
      table_access(table_id, 1'($urandom));
    end
    // back-to-back data writes step the index
    apb_write(R_TABLE + 16'h70, 32'h0);
    for (int index = 0; index < 16; index++) begin
      apb_write(R_TABLE + 16'h74, 32'h1000 + 32'(index));
    end
    expect_read(R_TABLE + 16'h70, 32'd16);
    apb_write(R_TABLE + 16'h70, 32'h0);
    for (int index = 0; index < 16; index++) begin
      expect_read(R_TABLE + 16'h74, 32'h1000 + 32'(index));
    end
    // the index wraps
    apb_write(R_TABLE + 16'h00, 32'hFFFF);
    table_access(0, 1'b1);
    expect_read(R_TABLE + 16'h00, 32'h0);
    // slow owner
    owner_delay_max = 600;
    for (int step = 0; step < 6; step++)
      table_access($urandom_range(0, N_TABLES - 1), 1'($urandom));
    owner_delay_max = 30;
    // tables in use while running: writes refused, reads served, inactive slot-map bank writable
    apb_write(R_CTRL, 32'h0);
    in_use = '1;
    for (int step = 0; step < 60; step++) begin
      int table_id = $urandom_range(0, N_TABLES - 1);
      if (table_id == 8) begin
        apb_write(R_TABLE + 16'h80, 32'($urandom_range(0, 16383)));
      end
      table_access(table_id, 1'($urandom));
    end
    apb_write(R_TABLE + 16'h80, 32'h2005);
    table_access(8, 1'b1);
    check(!owner_log[0].refused, "inactive slot-map bank write refused");
    apb_write(R_TABLE + 16'h80, 32'h0005);
    table_access(8, 1'b1);
    check(owner_log[0].refused, "active slot-map bank write accepted");
    in_use = '0;
    apb_write(R_CTRL, 32'h1);
  endtask

  task automatic switch_bank(input logic bank);
    @(negedge clk);
    slot_switch = 1'b1;
    slot_switch_bank = bank;
    @(negedge clk);
    slot_switch = 1'b0;
  endtask

  task automatic test_slot_banks();
    // mark bank 1 ready for a commit, bank 0 is active
    apb_write(R_SLOT_BANK, 32'h0000_0330);
    expect_read(R_SLOT_BANK, 32'h0000_0320);
    check(slot_bank.ready == 2'b10 && slot_bank.source[1] == SWITCH_COMMIT && !slot_bank.active,
          "bank outputs after marking");
    switch_bank(1'b1);
    expect_read(R_SLOT_BANK, 32'h0000_0221);
    check(slot_bank.active && slot_bank.ready == 2'b00, "bank outputs after switch");
    expect_read(R_IRQ_STATUS, 32'h800);
    apb_write(R_IRQ_STATUS, 32'h800);
    // mark bank 0 for the countdown, then cancel and mark again
    apb_write(R_SLOT_BANK, 32'h0000_0010);
    expect_read(R_SLOT_BANK, 32'h0000_0011);
    apb_write(R_SLOT_BANK, 32'h0000_0000, 4'b0001);
    expect_read(R_SLOT_BANK, 32'h0000_0001);
    apb_write(R_SLOT_BANK, 32'h0000_0010);
    // DP_RESET keeps the bank state
    apb_write(R_CTRL, 32'h0);
    apb_write(R_CTRL, 32'h1);
    expect_read(R_SLOT_BANK, 32'h0000_0011);
    // a write that meets a switch changes no ready bit
    fork
      apb_write(R_SLOT_BANK, 32'h0000_0330);
      begin
        wait_completion(R_SLOT_BANK);
        slot_switch = 1'b1;
        slot_switch_bank = 1'b0;
        @(negedge clk);
        slot_switch = 1'b0;
      end
    join
    expect_read(R_SLOT_BANK, 32'h0000_0220);
    // marking the active bank is ignored
    apb_write(R_SLOT_BANK, 32'h0000_0010);
    expect_read(R_SLOT_BANK, 32'h0000_0000);
    apb_write(R_SLOT_BANK, 32'h0000_0100);
    expect_read(R_SLOT_BANK, 32'h0000_0100);
    // i_rst_n clears it
    reset_dut(4);
    expect_read(R_SLOT_BANK, 32'h0);
  endtask

  task automatic test_counters();
    int expected[3][4];
    for (int layer = 0; layer < 3; layer++)
      for (int kind = 0; kind < 4; kind++) expected[layer][kind] = 0;
    // random events, with reads and clears in between
    for (int step = 0; step < 400; step++) begin
      int layer = $urandom_range(0, 2);
      int kind = $urandom_range(0, 3);
      if ($urandom_range(0, 4) != 0) begin
        int count = $urandom_range(1, 5);
        for (int pulse = 0; pulse < count; pulse++) begin
          for (int source_layer = 0; source_layer < LAYERS; source_layer++) begin
            for (int source_kind = 0; source_kind < 4; source_kind++) begin
              bit fire = 1'($urandom_range(0, 1));
              case (source_kind)
                0: layer_events.rs_corrected[source_layer] = fire;
                1: layer_events.rs_uncorrectable[source_layer] = fire;
                2: layer_events.ts_dropped[source_layer] = fire;
                default: layer_events.ts_late[source_layer] = fire;
              endcase
              expected[source_layer][source_kind] += int'(fire);
            end
          end
          @(negedge clk);
          layer_events = '0;
          if ($urandom_range(0, 1)) @(negedge clk);
        end
      end else if ($urandom_range(0, 1)) begin
        apb_write(R_COUNT + 16'(16 * layer + 4 * kind), $urandom);
        expected[layer][kind] = 0;
      end else begin
        expect_read(R_COUNT + 16'(16 * layer + 4 * kind),
                    layer < LAYERS ? 32'(expected[layer][kind]) : 32'h0);
      end
    end
    for (int layer = 0; layer < 3; layer++) begin
      for (int kind = 0; kind < 4; kind++) begin
        expect_read(R_COUNT + 16'(16 * layer + 4 * kind),
                    layer < LAYERS ? 32'(expected[layer][kind]) : 32'h0);
      end
    end
    // an increment that meets the clear counts once
    layer_events.rs_corrected[0] = 1'b1;
    repeat (3) @(negedge clk);
    layer_events = '0;
    fork
      apb_write(R_COUNT, 32'h0);
      begin
        wait_completion(R_COUNT);
        layer_events.rs_corrected[0] = 1'b1;
        @(negedge clk);
        layer_events = '0;
      end
    join
    expect_read(R_COUNT, 32'd1);
    apb_write(R_IRQ_STATUS, 32'hFFF);

    // saturation and clear on the narrow instance
    for (int pulse = 0; pulse < 20; pulse++) begin
      narrow_increment = 2'b11;
      @(negedge clk);
    end
    narrow_increment = 2'b00;
    @(negedge clk);
    check(narrow_count[0] == 4'hF && narrow_count[1] == 4'hF, "narrow counters not saturated");
    narrow_clear = 2'b01;
    narrow_increment = 2'b01;
    @(negedge clk);
    narrow_clear = 2'b10;
    narrow_increment = 2'b00;
    @(negedge clk);
    narrow_clear = 2'b00;
    @(negedge clk);
    check(narrow_count[0] == 4'd1 && narrow_count[1] == 4'd0, "narrow clear");
  endtask

  // capture buffers
  task automatic check_tmcc_words(input logic [203:0] frame);
    for (int word = 0; word < N_TMCC_WORDS; word++) begin
      logic [31:0] expected = '0;
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        if (word * 32 + bit_index < 204) expected[bit_index] = frame[word*32+bit_index];
      end
      expect_read(R_TMCC_RAW + 16'(4 * word), expected);
    end
  endtask

  task automatic check_ac_words(input logic [AC_WIDTH-1:0] bits);
    for (int word = 0; word < N_AC_WORDS; word++) begin
      logic [31:0] expected = '0;
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        if (word * 32 + bit_index < AC_WIDTH) expected[bit_index] = bits[word*32+bit_index];
      end
      expect_read(R_AC_BITS + 16'(4 * word), expected);
    end
  endtask

  task automatic send_frame(input logic [203:0] frame);
    @(negedge clk);
    tmcc_frame = frame;
    tmcc_frame_valid = 1'b1;
    @(negedge clk);
    tmcc_frame_valid = 1'b0;
    tmcc_frame = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endtask

  task automatic test_capture();
    logic [203:0] first, second, third;
    logic [AC_WIDTH-1:0] ac_first;
    logic [32*N_AC_WORDS-1:0] ac_random;
    first  = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    second = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    third  = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    send_frame(first);
    expect_read(R_TMCC_RAW_STATUS, 32'h1);
    // a frame while the first is held is missed, and the held words do not tear
    fork
      check_tmcc_words(first);
      begin
        repeat (10) @(negedge clk);
        send_frame(second);
      end
    join
    check_tmcc_words(first);
    expect_read(R_TMCC_RAW_STATUS, 32'h3);
    expect_read(R_IRQ_STATUS, 32'h20);
    apb_write(R_TMCC_RAW_STATUS, 32'h3);
    expect_read(R_TMCC_RAW_STATUS, 32'h0);
    send_frame(second);
    check_tmcc_words(second);
    // a frame in the releasing cycle is captured
    fork
      apb_write(R_TMCC_RAW_STATUS, 32'h1);
      begin
        wait_completion(R_TMCC_RAW_STATUS);
        tmcc_frame = third;
        tmcc_frame_valid = 1'b1;
        @(negedge clk);
        tmcc_frame_valid = 1'b0;
      end
    join
    expect_read(R_TMCC_RAW_STATUS, 32'h1);
    check_tmcc_words(third);
    apb_write(R_TMCC_RAW_STATUS, 32'h1);

    // ac buffer
    for (int word = 0; word < N_AC_WORDS; word++) ac_random[word*32+:32] = $urandom;
    ac_first = ac_random[AC_WIDTH-1:0];
    @(negedge clk);
    ac_bits   = ac_first;
    ac_symbol = 8'd117;
    ac_count  = 9'd260;
    ac_valid  = 1'b1;
    @(negedge clk);
    ac_valid  = 1'b0;
    ac_bits   = ~ac_first;
    ac_symbol = 8'd3;
    expect_read(R_AC_STATUS, {7'd0, 9'd260, 8'd117, 8'h01});
    check_ac_words(ac_first);
    ac_valid = 1'b1;
    @(negedge clk);
    ac_valid = 1'b0;
    expect_read(R_AC_STATUS, {7'd0, 9'd260, 8'd117, 8'h03});
    check_ac_words(ac_first);
    apb_write(R_AC_STATUS, 32'h1);
    expect_read(R_AC_STATUS, {7'd0, 9'd260, 8'd117, 8'h02});
    apb_write(R_AC_STATUS, 32'h2);
    expect_read(R_AC_STATUS, {7'd0, 9'd260, 8'd117, 8'h00});
    expect_read(R_IRQ_STATUS, 32'h60);
  endtask

  // background traffic for the reset tests
  bit traffic_on = 1'b0;
  task automatic unit_traffic();
    while (traffic_on) begin
      @(negedge clk);
      events = 6'($urandom) & 6'($urandom) & 6'($urandom);
      layer_events = $urandom & $urandom;
      lock = 4'($urandom);
      tmcc_frame_valid = ($urandom_range(0, 40) == 0);
    end
    events = '0;
    layer_events = '0;
    tmcc_frame_valid = 1'b0;
    lock = '0;
  endtask

  task automatic apb_traffic(input int transfers);
    for (int step = 0; step < transfers; step++) begin
      int pick = $urandom_range(0, 3);
      if (pick == 0) begin
        table_access($urandom_range(0, N_TABLES - 1), 1'($urandom));
      end else if (pick == 1) begin
        rw_reg_t target = rw_regs[$urandom_range(0, rw_regs.size()-1)];
        logic [31:0] data = $urandom;
        apb_write(target.addr, data);
        model_write(target.addr, data, 4'hF);
      end else begin
        rw_reg_t target = rw_regs[$urandom_range(0, rw_regs.size()-1)];
        expect_read(target.addr, rw_value[target.addr]);
      end
    end
  endtask

  // i_rst_n in the middle of a transfer, then an access in the first cycle after reset
  task automatic test_reset_mid_traffic();
    logic [31:0] rdata;
    for (int round = 0; round < 12; round++) begin
      int delay = $urandom_range(5, 400);
      owner_delay_max = (round % 2) ? 200 : 10;
      apb_write(R_CTRL, 32'h0);
      traffic_on = 1'b1;
      fork
        unit_traffic();
        begin
          fork
            apb_traffic(1000);
            repeat (delay) @(negedge clk);
          join_any
          disable fork;
        end
      join_any
      // the bridge is reset with the block, so the transfer is abandoned
      rst_n = 1'b0;
      traffic_on = 1'b0;
      psel = 1'b0;
      penable = 1'b0;
      @(negedge clk);
      check(!dp_rst_n, "o_dp_rst_n high the cycle after i_rst_n fell");
      for (int hold = 0; hold < 3; hold++) begin
        check(!pready && !tbus_req.valid && !irq, "outputs active in reset");
        @(negedge clk);
      end
      build_rw_model();
      owner_log.delete();
      // setup phase in the first cycle after reset
      rst_n = 1'b1;
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = (round % 3 == 0) ? R_PATH_THRESHOLD : (round % 3 == 1) ? R_CTRL : R_TABLE + 16'h24;
      pstrb = '0;
      @(negedge clk);
      penable = 1'b1;
      while (!pready) @(negedge clk);
      rdata = prdata;
      check(!pslverr, "first access after reset errored");
      if (round % 3 == 0) check(rdata == 32'd3285, "first read after reset");
      if (round % 3 == 1) check(rdata == 32'h1, "CTRL after reset");
      if (round % 3 == 2) begin
        check(owner_log.size() == 1 && owner_log[0].index == 0 && owner_log[0].table_id == 2,
              "table index not reset");
        check(rdata == owner_value(2, 0), "first table read after reset");
        rw_value[R_TABLE+16'h20] = 32'h1;
      end
      @(posedge clk);
      #1;
      psel = 1'b0;
      penable = 1'b0;
      @(negedge clk);
      check_reset_values();
    end

    // a transfer held through reset is served from the start afterwards
    owner_delay_min = 200;
    owner_delay_max = 500;
    apb_write(R_TABLE + 16'h50, 32'd77);
    owner_log.delete();
    fork
      begin
        logic [31:0] held_data;
        bit held_error;
        idle_max = 0;
        apb_transfer(1'b0, R_TABLE + 16'h54, '0, '0, held_data, held_error);
        idle_max = 3;
        check(!held_error && held_data == owner_value(5, 0), "held transfer after reset");
      end
      begin
        repeat (20) @(negedge clk);
        check(tbus_req.valid && tbus_req.index == 16'd77, "table request before reset");
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end
    join
    check(owner_log.size() == 1 && owner_log[0].index == 0 && owner_log[0].table_id == 5,
          "held transfer reached the owner with a stale index");
    expect_read(R_TABLE + 16'h50, 32'd1);
    owner_delay_min = 0;
    owner_delay_max = 30;
  endtask

  // DP_RESET in mid-traffic keeps every register
  task automatic test_dp_reset_mid_traffic();
    int counted;
    logic [31:0] rdata;
    apb_write(R_SLOT_BANK, 32'h0000_0310);
    apb_write(R_IRQ_ENABLE, 32'hFFF);
    model_write(R_IRQ_ENABLE, 32'hFFF, 4'hF);
    for (int round = 0; round < 8; round++) begin
      traffic_on = 1'b1;
      fork
        unit_traffic();
        begin
          apb_write(R_CTRL, 32'h0);
          apb_traffic($urandom_range(5, 60));
          fork
            apb_write(R_CTRL, 32'h1);
            begin
              wait_completion(R_CTRL);
              @(negedge clk);
              check(!dp_rst_n, "o_dp_rst_n not low after DP_RESET write");
            end
          join
          apb_traffic($urandom_range(5, 30));
          check(!dp_rst_n, "o_dp_rst_n rose under DP_RESET");
          // an access in the first cycle after DP_RESET is cleared
          idle_max = 0;
          apb_write(R_CTRL, 32'h0);
          check(dp_rst_n, "o_dp_rst_n low after DP_RESET cleared");
          expect_read(R_CTRL, 32'h0);
          idle_max   = 3;
          traffic_on = 1'b0;
        end
      join
      check_rw_model();
      expect_read(R_SLOT_BANK, 32'h0000_0300);
      expect_read(R_CTRL, 32'h0);
    end
    // counters and interrupt status survive DP_RESET
    apb_write(R_IRQ_STATUS, 32'hFFF);
    apb_write(R_COUNT + 16'h4, 32'h0);
    counted = 0;
    repeat (5) begin
      layer_events.rs_uncorrectable[0] = 1'b1;
      @(negedge clk);
      layer_events = '0;
      counted++;
    end
    events.cfg_tdi_region = 1'b1;
    @(negedge clk);
    events = '0;
    apb_write(R_CTRL, 32'h1);
    apb_read(R_COUNT + 16'h4, rdata);
    check(rdata == 32'(counted), "counter lost under DP_RESET");
    expect_read(R_IRQ_STATUS, 32'h200);
    check(irq, "irq dropped under DP_RESET");
    apb_write(R_CTRL, 32'h0);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test");
    drive_inputs_quiet();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    rst_n = 1'b0;
    build_rw_model();
    reset_dut(5);
    case (test_name)
      "reset_values": test_reset_values();
      "register_random": test_register_random();
      "strobes": test_strobes();
      "slave_errors": test_slave_errors();
      "interrupts": test_interrupts();
      "commit": test_commit();
      "commit_dp_reset": test_commit_dp_reset();
      "tables": test_tables();
      "slot_banks": test_slot_banks();
      "counters": test_counters();
      "capture": test_capture();
      "reset_mid_traffic": test_reset_mid_traffic();
      "dp_reset_mid_traffic": test_dp_reset_mid_traffic();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    repeat (5) @(negedge clk);
    $display("%0d checks in %0d cycles", checks, cycle);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

  // cover points, with the DP reset that i_rst_n itself gives left out
  logic dp_rst_source_n;
  assign dp_rst_source_n = dp_rst_n || !rst_n;

  zk_reset_cover u_reset_cover (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_dp_rst_n(dp_rst_source_n),
      .i_traffic (psel)
  );

endmodule
