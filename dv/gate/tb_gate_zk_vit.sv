`timescale 1ns / 1ps

module tb_gate_zk_vit #(
    parameter int LAYERS = 3
);

  localparam int LLR_BITS = 8;
  localparam int TAG_BITS = 10;
  localparam int MAX_ERRORS = 10;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic dp_rst_n;
  logic llr_valid;
  logic llr_ready;
  logic [LLR_BITS-1:0] llr_data;
  logic [TAG_BITS-1:0] llr_tag;
  logic [LAYERS-1:0] restart;
  logic [LAYERS-1:0] switch_pulse;
  logic byte_valid;
  logic byte_ready;
  logic [7:0] byte_data;
  logic [TAG_BITS-1:0] byte_tag;
  logic busy;

  zk_vit dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_dp_rst_n  (dp_rst_n),
      .i_test_mode (1'b0),
      .i_llr_valid (llr_valid),
      .o_llr_ready (llr_ready),
      .i_llr_data  (llr_data),
      .i_llr_tag   (llr_tag),
      .i_restart   (restart),
      .i_switch    (switch_pulse),
      .o_byte_valid(byte_valid),
      .i_byte_ready(byte_ready),
      .o_byte_data (byte_data),
      .o_byte_tag  (byte_tag),
      .o_busy      (busy)
  );

  // outputs of the RTL run
  logic exp_llr_ready;
  logic exp_byte_valid;
  logic [7:0] exp_byte_data;
  logic [TAG_BITS-1:0] exp_byte_tag;
  logic exp_busy;

  int errors;

  // Icarus gets $isunknown wrong on a concatenation, so the reduction is used instead
  function automatic bit unknown(input logic [63:0] value);
    return (^value) === 1'bx;
  endfunction

  task automatic mismatch(input longint cycle, input string what);
    $display("cycle %0d: %s", cycle, what);
    errors++;
    if (errors >= MAX_ERRORS) $fatal(1, "GATE FAILED after %0d mismatches", errors);
  endtask

  initial begin
    string trace_file;
    int fd;
    int code;
    longint cycle;
    longint checked;
    longint bytes;
    longint before_first;
    bit out_of_reset;

    if (!$value$plusargs("trace=%s", trace_file)) $fatal(1, "no +trace= given");
    fd = $fopen(trace_file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", trace_file);

    errors = 0;
    cycle = 0;
    checked = 0;
    bytes = 0;
    before_first = 0;
    out_of_reset = 1'b0;

    // every line holds the inputs of one clock and the RTL outputs before its edge
    forever begin
      code = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          rst_n,
          dp_rst_n,
          llr_valid,
          llr_data,
          llr_tag,
          restart,
          switch_pulse,
          byte_ready,
          exp_llr_ready,
          exp_byte_valid,
          exp_byte_data,
          exp_byte_tag,
          exp_busy
      );
      if (code == -1) break;
      if (code != 13) $fatal(1, "%s line %0d: %0d fields read", trace_file, cycle + 1, code);
      #4;

      // every output bit in every clock from the first one with i_rst_n high
      if (rst_n === 1'b1) out_of_reset = 1'b1;
      if (out_of_reset) begin
        if (unknown({llr_ready, byte_valid, byte_data, byte_tag, busy})) begin
          mismatch(cycle, $sformatf(
                   "unknown output: ready %b valid %b byte %b tag %b busy %b",
                   llr_ready,
                   byte_valid,
                   byte_data,
                   byte_tag,
                   busy
                   ));
        end else if ({llr_ready, byte_valid, byte_data, byte_tag, busy} !==
                     {exp_llr_ready, exp_byte_valid, exp_byte_data, exp_byte_tag, exp_busy}) begin
          mismatch(cycle, $sformatf(
                   "ready %b valid %b byte %h tag %h busy %b, RTL %b %b %h %h %b",
                   llr_ready,
                   byte_valid,
                   byte_data,
                   byte_tag,
                   busy,
                   exp_llr_ready,
                   exp_byte_valid,
                   exp_byte_data,
                   exp_byte_tag,
                   exp_busy
                   ));
        end
        if (exp_byte_valid && byte_ready) bytes++;
        if (bytes == 0) before_first++;
        checked++;
      end

      @(negedge clk);
      cycle++;
    end
    $fclose(fd);

    $display("%0d clocks compared after reset, %0d of them before the first byte, %0d bytes",
             checked, before_first, bytes);
    if (!out_of_reset || bytes == 0) $fatal(1, "GATE FAILED: trace has no bytes after reset");
    if (errors != 0) $fatal(1, "GATE FAILED with %0d mismatches", errors);
    $display("GATE PASSED");
    $finish;
  end

endmodule
