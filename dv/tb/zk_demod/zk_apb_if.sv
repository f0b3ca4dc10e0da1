interface zk_apb_if (
    input logic clk,
    input logic rst_n
);

  // completer may hold a table access this long (zk_regs bound) plus the hop
  localparam int TABLE_WAIT_MAX = 65536 + 8;
  localparam logic [15:0] TABLE_FIRST = 16'h0200;
  localparam logic [15:0] TABLE_LAST = 16'h028F;

  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [ 2:0] pprot = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  int          transfers = 0;
  int          errors = 0;
  int          longest_wait = 0;

  function automatic bit is_table_data(input logic [15:0] addr);
    return addr >= TABLE_FIRST && addr <= TABLE_LAST && addr[3:2] == 2'd1;
  endfunction

  // one transfer, entered and left at a falling edge; a transfer that follows
  // at once has its setup phase in the cycle after the completing one
  task automatic xfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                      input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits;
    bit saw_reset;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    waits = 0;
    saw_reset = !rst_n;
    while (pready !== 1'b1) begin
      @(negedge clk);
      waits++;
      saw_reset |= !rst_n;
      if (waits > TABLE_WAIT_MAX) $fatal(1, "apb: no PREADY for %0d cycles at 0x%04h", waits, addr);
    end
    if (!saw_reset && waits != 0 && !is_table_data(addr))
      $fatal(1, "apb: register access at 0x%04h took %0d wait states", addr, waits);
    if (^prdata === 1'bx && !write) $fatal(1, "apb: read data at 0x%04h has unknown bits", addr);
    if (pslverr === 1'bx) $fatal(1, "apb: PSLVERR unknown at 0x%04h", addr);
    rdata = prdata;
    err   = pslverr;
    if (err && !write && rdata != 0)
      $fatal(1, "apb: error read at 0x%04h returned 0x%08h", addr, rdata);
    if (waits > longest_wait) longest_wait = waits;
    transfers++;
    errors += err;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data, output bit err);
    logic [31:0] unused;
    xfer(1'b1, addr, data, 4'hF, unused, err);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output bit err);
    xfer(1'b0, addr, 32'h0, 4'h0, data, err);
  endtask

  // the access must complete without error
  task automatic write_ok(input logic [15:0] addr, input logic [31:0] data);
    bit err;
    write(addr, data, err);
    if (err) $fatal(1, "apb: write 0x%08h to 0x%04h answered with PSLVERR", data, addr);
  endtask

  task automatic read_ok(input logic [15:0] addr, output logic [31:0] data);
    bit err;
    read(addr, data, err);
    if (err) $fatal(1, "apb: read of 0x%04h answered with PSLVERR", addr);
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] value,
                             input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    read_ok(addr, data);
    if ((data & mask) != (value & mask))
      $fatal(
          1, "apb: 0x%04h reads 0x%08h, expected 0x%08h under mask 0x%08h", addr, data, value, mask
      );
  endtask

  task automatic expect_error(input bit write, input logic [15:0] addr, input logic [31:0] data,
                              input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit err;
    xfer(write, addr, data, strb, rdata, err);
    if (!err)
      $fatal(1, "apb: %s of 0x%04h completed without PSLVERR", write ? "write" : "read", addr);
  endtask

  // requester rules
  property p_enable_after_setup;
    @(posedge clk) $rose(
        penable
    ) |-> $past(
        psel && !penable
    ) && psel;
  endproperty
  a_enable_after_setup :
  assert property (p_enable_after_setup);

  property p_hold_until_ready;
    @(posedge clk) disable iff (!rst_n) psel && penable && !pready |=> psel && penable && $stable(
        paddr
    ) && $stable(
        pwrite
    ) && $stable(
        pwdata
    ) && $stable(
        pstrb
    );
  endproperty
  a_hold_until_ready :
  assert property (p_hold_until_ready);

  // completer rules
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  a_known_ready :
  assert property (@(posedge clk) psel && penable |-> !$isunknown(pready));

endinterface
