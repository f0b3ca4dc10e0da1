`timescale 1ns / 100ps

module tb_zk_cg;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic       enable;
  logic       test_enable;
  logic       gated_clk;
  logic [7:0] source_r;
  logic [7:0] gated_r;
  logic [7:0] return_r;

  zk_cg u_cg (
      .i_clk        (clk),
      .i_enable     (enable),
      .i_test_enable(test_enable),
      .o_clk        (gated_clk)
  );

  // i_clk to the gated clock and back, each a one-cycle step
  always_ff @(posedge clk) source_r <= source_r + 8'd1;
  always_ff @(posedge gated_clk) gated_r <= source_r;
  always_ff @(posedge clk) return_r <= gated_r;

  // reference on i_clk with the enable sampled at the same edge
  logic [7:0] model_gated_r;
  logic [7:0] model_return_r;

  always_ff @(posedge clk) begin
    if (enable || test_enable) model_gated_r <= source_r;
    model_return_r <= model_gated_r;
  end

  int     errors = 0;
  longint enabled = 0;
  longint start_count;

  always @(negedge clk) begin
    if (gated_r !== model_gated_r || return_r !== model_return_r) begin
      errors++;
      if (errors < 10)
        $display("cycle %0t: gated %0d (model %0d), return %0d (model %0d)", $time, gated_r,
                 model_gated_r, return_r, model_return_r);
    end
  end

  longint cycles = 0;

  always @(posedge clk) begin
    cycles++;
    if (enable || test_enable) enabled++;
  end

  bind zk_cg zk_cg_count u_count (.i_clk(o_clk));

  initial begin
    enable   = 1'b1;
    test_enable = $test$plusargs("test_enable");
    source_r = '0;
    gated_r  = '0;
    return_r = '0;
    model_gated_r = '0;
    model_return_r = '0;
    repeat (2) @(negedge clk);
    start_count = u_cg.u_count.count;
    enabled = 0;
    cycles = 0;

    // enable changed at both edges and with glitches inside the high phase
    for (int k = 0; k < 20000; k++) begin
      case ($urandom_range(3))
        0: @(negedge clk) enable = $urandom_range(1);
        1: @(posedge clk) enable <= $urandom_range(1);
        2: begin
          @(posedge clk);
          #0.5 enable = ~enable;
          #0.2 enable = ~enable;
        end
        default: @(negedge clk);
      endcase
    end
    @(negedge clk);
    if (u_cg.u_count.count - start_count != 64'(enabled))
      $fatal(1, "zk_cg counted %0d enabled cycles, the bench %0d",
             u_cg.u_count.count - start_count, enabled);
    if (errors != 0) $fatal(1, "%0d cycles differ from the model", errors);
    if (test_enable && u_cg.u_count.count - start_count != 64'(cycles))
      $fatal(1, "test enable high: %0d gated edges in %0d cycles", u_cg.u_count.count - start_count,
             cycles);
    $display("%0d enabled cycles counted", enabled);
    $display("TEST PASSED");
    $finish;
  end

endmodule
