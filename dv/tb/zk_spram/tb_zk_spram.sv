module tb_zk_spram;

  localparam int OPS = 40000;
  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // one deep, one wide and one small array cover each tiling shape and the flop array
  `define ZK_SPRAM_CHECKER(NAME, D, W) \
  logic NAME``_ce, NAME``_we, NAME``_sleep; \
  logic [$clog2(D)-1:0] NAME``_addr; \
  logic [W-1:0] NAME``_wdata, NAME``_rdata; \
  zk_spram #(.DEPTH(D), .WIDTH(W)) u_``NAME ( \
    .i_clk(clk), .i_test_mode(1'b0), .i_ce(NAME``_ce), .i_we(NAME``_we), .i_addr(NAME``_addr), \
    .i_wdata(NAME``_wdata), .o_rdata(NAME``_rdata), .i_sleep(NAME``_sleep));

  `ZK_SPRAM_CHECKER(deep, 5000, 20)
  `ZK_SPRAM_CHECKER(wide, 200, 70)
  `ZK_SPRAM_CHECKER(tiny, 64, 16)

  task automatic exercise_deep();
    logic [19:0] model[5000];
    bit known[5000];
    int addr;
    int reads = 0;
    deep_ce = 0; deep_we = 0; deep_sleep = 0; deep_addr = '0; deep_wdata = '0;
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      deep_ce = $urandom_range(0, 3) != 0;
      deep_we = $urandom_range(0, 1);
      addr = $urandom_range(0, 4999);
      deep_addr = 13'(addr);
      deep_wdata = 20'($urandom);
      if (op == OPS / 2) begin
        deep_ce = 0;
        deep_sleep = 1;
        repeat (3) @(negedge clk);
        deep_sleep = 0;
        foreach (known[i]) known[i] = 0;
        @(negedge clk);
        continue;
      end
      if (deep_ce && deep_we) begin
        model[addr] = deep_wdata;
        known[addr] = 1;
      end else if (deep_ce && known[addr]) begin
        @(negedge clk);
        deep_ce = 0;
        reads++;
        if (deep_rdata !== model[addr]) begin
          $fatal(1, "deep: addr %0d read %h expected %h", addr, deep_rdata, model[addr]);
        end
      end
    end
    deep_ce = 0;
    if (reads < OPS / 8) $fatal(1, "deep: only %0d checked reads", reads);
  endtask

  task automatic exercise_wide();
    logic [69:0] model[200];
    bit known[200];
    int addr;
    int reads = 0;
    wide_ce = 0; wide_we = 0; wide_sleep = 0; wide_addr = '0; wide_wdata = '0;
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      wide_ce = 1;
      wide_we = $urandom_range(0, 1);
      addr = $urandom_range(0, 199);
      wide_addr = 8'(addr);
      wide_wdata = {6'($urandom), $urandom, $urandom};
      if (wide_we) begin
        model[addr] = wide_wdata;
        known[addr] = 1;
      end else if (known[addr]) begin
        @(negedge clk);
        wide_ce = 0;
        reads++;
        if (wide_rdata !== model[addr]) begin
          $fatal(1, "wide: addr %0d read %h expected %h", addr, wide_rdata, model[addr]);
        end
      end
    end
    wide_ce = 0;
    if (reads < OPS / 8) $fatal(1, "wide: only %0d checked reads", reads);
  endtask

  task automatic exercise_tiny();
    logic [15:0] model[64];
    bit known[64];
    int addr;
    int reads = 0;
    tiny_ce = 0; tiny_we = 0; tiny_sleep = 0; tiny_addr = '0; tiny_wdata = '0;
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      tiny_ce = 1;
      tiny_we = $urandom_range(0, 1);
      addr = $urandom_range(0, 63);
      tiny_addr = 6'(addr);
      tiny_wdata = 16'($urandom);
      if (tiny_we) begin
        model[addr] = tiny_wdata;
        known[addr] = 1;
      end else if (known[addr]) begin
        @(negedge clk);
        tiny_ce = 0;
        reads++;
        if (tiny_rdata !== model[addr]) begin
          $fatal(1, "tiny: addr %0d read %h expected %h", addr, tiny_rdata, model[addr]);
        end
      end
    end
    tiny_ce = 0;
    if (reads < OPS / 8) $fatal(1, "tiny: only %0d checked reads", reads);
  endtask

  initial begin
    fork
      exercise_deep();
      exercise_wide();
      exercise_tiny();
    join
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

endmodule
