`timescale 1ns / 1ps

module tb_gate_zk_rs #(
    parameter int LAYERS = 3
);

  localparam int BYTE_TAG_BITS = 10;
  localparam int PKT_TAG_BITS = 16;
  localparam int TBUS_REQ_BITS = 54;
  localparam int TBUS_RSP_BITS = 34;
  localparam int OUT_BITS = 10 + PKT_TAG_BITS + 3 * LAYERS + TBUS_RSP_BITS;
  localparam int MAX_ERRORS = 10;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic dp_rst_n;
  logic byte_valid;
  logic byte_ready;
  logic [7:0] byte_data;
  logic [BYTE_TAG_BITS-1:0] byte_tag;
  logic pkt_valid;
  logic pkt_ready;
  logic [7:0] pkt_data;
  logic [PKT_TAG_BITS-1:0] pkt_tag;
  logic [LAYERS-1:0] restart;
  logic [LAYERS-1:0] switch_pulse;
  logic [LAYERS-1:0] locked;
  logic [LAYERS-1:0] corrected;
  logic [LAYERS-1:0] uncorrectable;
  logic [TBUS_REQ_BITS-1:0] tbus_req;
  logic [TBUS_RSP_BITS-1:0] tbus_rsp;

  zk_rs dut (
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

  // outputs of the RTL run
  logic exp_byte_ready;
  logic exp_pkt_valid;
  logic [7:0] exp_pkt_data;
  logic [PKT_TAG_BITS-1:0] exp_pkt_tag;
  logic [LAYERS-1:0] exp_locked;
  logic [LAYERS-1:0] exp_corrected;
  logic [LAYERS-1:0] exp_uncorrectable;
  logic [TBUS_RSP_BITS-1:0] exp_tbus_rsp;

  logic [OUT_BITS-1:0] outputs;
  logic [OUT_BITS-1:0] expected;

  assign outputs = {
    byte_ready, pkt_valid, pkt_data, pkt_tag, locked, corrected, uncorrectable, tbus_rsp
  };
  assign expected = {
    exp_byte_ready,
    exp_pkt_valid,
    exp_pkt_data,
    exp_pkt_tag,
    exp_locked,
    exp_corrected,
    exp_uncorrectable,
    exp_tbus_rsp
  };

  int errors;

  // Icarus gets $isunknown wrong on a concatenation, so the reduction is used instead
  function automatic bit unknown(input logic [OUT_BITS-1:0] value);
    return (^value) === 1'bx;
  endfunction

  // the first mismatches are printed, and every one is counted to the end of the trace
  task automatic mismatch(input longint cycle, input string what);
    if (errors < MAX_ERRORS) $display("cycle %0d: %s", cycle, what);
    errors++;
  endtask

  initial begin
    string trace_file;
    int fd;
    int code;
    longint cycle;
    longint checked;
    longint bytes;
    longint before_first;
    longint control_unknown;
    longint data_unknown_idle;
    longint data_unknown_valid;
    longint differ;
    bit out_of_reset;

    if (!$value$plusargs("trace=%s", trace_file)) $fatal(1, "no +trace= given");
    fd = $fopen(trace_file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", trace_file);

    errors = 0;
    cycle = 0;
    checked = 0;
    bytes = 0;
    before_first = 0;
    control_unknown = 0;
    data_unknown_idle = 0;
    data_unknown_valid = 0;
    differ = 0;
    out_of_reset = 1'b0;

    // every line holds the inputs of one clock and the RTL outputs before its edge
    forever begin
      code = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          rst_n,
          dp_rst_n,
          byte_valid,
          byte_data,
          byte_tag,
          pkt_ready,
          restart,
          switch_pulse,
          tbus_req,
          exp_byte_ready,
          exp_pkt_valid,
          exp_pkt_data,
          exp_pkt_tag,
          exp_locked,
          exp_corrected,
          exp_uncorrectable,
          exp_tbus_rsp
      );
      if (code == -1) break;
      if (code != 17) $fatal(1, "%s line %0d: %0d fields read", trace_file, cycle + 1, code);
      #4;

      // every output bit in every clock from the first one with i_rst_n high
      if (rst_n === 1'b1) out_of_reset = 1'b1;
      if (out_of_reset) begin
        if (unknown(outputs)) begin
          if (unknown({byte_ready, pkt_valid, locked, corrected, uncorrectable, tbus_rsp})) begin
            control_unknown++;
          end else if (unknown({pkt_data, pkt_tag})) begin
            if (exp_pkt_valid) data_unknown_valid++;
            else data_unknown_idle++;
          end
          mismatch(cycle, $sformatf(
                   "unknown output: ready %b valid %b data %b tag %b locked %b corrected %b uncorrectable %b table %b",
                   byte_ready,
                   pkt_valid,
                   pkt_data,
                   pkt_tag,
                   locked,
                   corrected,
                   uncorrectable,
                   tbus_rsp
                   ));
        end else if (outputs !== expected) begin
          differ++;
          mismatch(cycle, $sformatf(
                   "ready %b valid %b data %h tag %h locked %b corrected %b uncorrectable %b table %h, RTL %b %b %h %h %b %b %b %h",
                   byte_ready,
                   pkt_valid,
                   pkt_data,
                   pkt_tag,
                   locked,
                   corrected,
                   uncorrectable,
                   tbus_rsp,
                   exp_byte_ready,
                   exp_pkt_valid,
                   exp_pkt_data,
                   exp_pkt_tag,
                   exp_locked,
                   exp_corrected,
                   exp_uncorrectable,
                   exp_tbus_rsp
                   ));
        end
        if (exp_pkt_valid && pkt_ready) bytes++;
        if (bytes == 0) before_first++;
        checked++;
      end

      @(negedge clk);
      cycle++;
    end
    $fclose(fd);

    $display("%0d clocks compared after reset, %0d of them before the first byte, %0d bytes",
             checked, before_first, bytes);
    $display("clocks with a control output unknown: %0d", control_unknown);
    $display("clocks with packet data or tag unknown: %0d with o_pkt_valid low, %0d with it high",
             data_unknown_idle, data_unknown_valid);
    $display("clocks with known outputs that differ from the RTL: %0d", differ);
    if (!out_of_reset || bytes == 0) $fatal(1, "GATE FAILED: trace has no bytes after reset");
    if (errors != 0) $fatal(1, "GATE FAILED with %0d mismatches", errors);
    $display("GATE PASSED");
    $finish;
  end

endmodule
