// The mean phase of the SP and CP carriers of each output symbol must move by no
// more than the bound of phase.txt from one symbol to the next.
module zk_pilot_phase_check
  import zk_pkg::*;
(
    input logic     i_clk,
    input logic     i_take,
    input zk_cplx_t i_data,
    input zk_tag_t  i_tag
);

  localparam real UNITS_PER_RADIAN = 65536.0 / (2.0 * 3.141592653589793);

  bit  enabled = 1'b0;
  int  bound;
  int  pairs_expected;
  int  pairs = 0;
  int  violations = 0;
  int  symbols = 0;
  int  pilots = 0;
  int  worst = 0;
  int  previous;
  real sum_re = 0.0;
  real sum_im = 0.0;

  initial begin
    int fd;
    int code;
    if ($test$plusargs("phase_check")) begin
      fd = $fopen("phase.txt", "r");
      if (fd == 0) $fatal(1, "TEST FAILED: +phase_check without phase.txt");
      code = $fscanf(fd, "%d %d", bound, pairs_expected);
      if (code != 2) $fatal(1, "TEST FAILED: phase.txt unparsed");
      $fclose(fd);
      enabled = 1'b1;
    end
  end

  task automatic close_symbol();
    int angle;
    int step;
    if (pilots == 0) begin
      $display("ERROR: phase check, symbol %0d has no SP or CP", symbols);
      violations++;
    end
    angle = int'($atan2(sum_im, sum_re) * UNITS_PER_RADIAN);
    if (symbols > 0) begin
      step = angle - previous;
      if (step > 32768) step -= 65536;
      if (step < -32768) step += 65536;
      if (step < 0) step = -step;
      if (step > worst) worst = step;
      if (step > bound) begin
        $display("ERROR: pilot phase moved by %0d from output symbol %0d to %0d, bound %0d", step,
                 symbols - 1, symbols, bound);
        violations++;
      end
      pairs++;
    end
    previous = angle;
    symbols++;
    pilots = 0;
    sum_re = 0.0;
    sum_im = 0.0;
  endtask

  always @(posedge i_clk) begin
    if (enabled && i_take) begin
      if (i_tag.symbol_start && symbols + pilots > 0) close_symbol();
      if (i_tag.kind == KIND_SP || i_tag.kind == KIND_CP) begin
        sum_re += real'(i_data.re);
        sum_im += real'(i_data.im);
        pilots++;
      end
    end
  end

  final begin
    if (enabled) begin
      if (pilots > 0) close_symbol();
      $display("phase check: %0d symbol pairs, largest step %0d, bound %0d", pairs, worst, bound);
      if (violations != 0 || pairs != pairs_expected) begin
        $display("TEST FAILED: phase check, %0d steps over the bound, %0d of %0d pairs",
                 violations, pairs, pairs_expected);
      end
    end
  end

endmodule

bind tb_zk_pilot zk_pilot_phase_check u_phase_check (
    .i_clk (clk),
    .i_take(rst_n && dp_rst_n && fd_out_valid && fd_out_ready),
    .i_data(fd_out_data),
    .i_tag (fd_out_tag)
);
