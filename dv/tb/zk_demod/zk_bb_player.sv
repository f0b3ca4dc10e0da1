module zk_bb_player (
    input  logic        i_clk,
    output logic        o_valid,
    output logic [11:0] o_i,
    output logic [11:0] o_q
);

  // samples are at least this many clocks apart (doc/sync.rst)
  localparam int MIN_SPACING = 24;

  logic   [11:0] sample_i         [$];
  logic   [11:0] sample_q         [$];

  int            spacing = 48;
  bit            running = 1'b0;
  // clocks to the next strobe, decided at each falling edge
  int            countdown = 0;
  int            played = 0;
  longint        cycle = 0;
  longint        first_cycle = -1;

  // spacing changes after the start, to find a sample index from a cycle
  int            start_spacing = 48;
  longint        change_cycle         [$];
  longint        change_sample        [$];
  int            change_clocks        [$];

  initial begin
    o_valid = 1'b0;
    o_i = '0;
    o_q = '0;
  end

  task automatic load(input string path);
    int fd;
    int count;
    logic [11:0] i, q;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "player: cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%h %h\n", i, q);
      if (count != 2) break;
      sample_i.push_back(i);
      sample_q.push_back(q);
    end
    $fclose(fd);
    if (sample_i.size() == 0) $fatal(1, "player: no samples in %s", path);
    $display("player: %0d samples from %s", sample_i.size(), path);
  endtask

  task automatic start(input int clocks_per_sample);
    if (clocks_per_sample < MIN_SPACING)
      $fatal(1, "player: spacing %0d below %0d", clocks_per_sample, MIN_SPACING);
    spacing       = clocks_per_sample;
    start_spacing = clocks_per_sample;
    countdown     = 0;
    running       = 1'b1;
  endtask

  // the strobe already counting down keeps its old distance
  task automatic set_spacing(input int clocks_per_sample);
    if (clocks_per_sample < MIN_SPACING)
      $fatal(1, "player: spacing %0d below %0d", clocks_per_sample, MIN_SPACING);
    change_cycle.push_back(cycle);
    change_sample.push_back(longint'(played));
    change_clocks.push_back(clocks_per_sample);
    spacing = clocks_per_sample;
  endtask

  // samples played by a cycle, within one sample
  function automatic longint sample_at(input longint at_cycle);
    longint base_cycle, base_sample;
    int clocks;
    base_cycle  = first_cycle;
    base_sample = 0;
    clocks      = start_spacing;
    foreach (change_cycle[k])
      if (at_cycle >= change_cycle[k]) begin
        base_cycle  = change_cycle[k];
        base_sample = change_sample[k];
        clocks      = change_clocks[k];
      end
    return base_sample + (at_cycle - base_cycle) / clocks;
  endfunction

  function automatic int remaining();
    return sample_i.size() - played;
  endfunction

  // return at the falling edge that is k falling edges before the next strobe
  // is driven (k = 0: the strobe is driven at this edge)
  task automatic sync_to(input int k);
    if (k >= spacing) $fatal(1, "player: cannot sync %0d edges ahead at spacing %0d", k, spacing);
    do @(posedge i_clk); while (!(running && countdown == k));
    @(negedge i_clk);
  endtask

  always @(posedge i_clk) cycle <= cycle + 1;

  always @(negedge i_clk) begin
    o_valid <= 1'b0;
    if (running) begin
      if (countdown == 0) begin
        if (played >= sample_i.size()) $fatal(1, "player: ran out of samples after %0d", played);
        o_valid <= 1'b1;
        o_i <= sample_i[played];
        o_q <= sample_q[played];
        if (first_cycle < 0) first_cycle = cycle;
        played <= played + 1;
        countdown <= spacing - 1;
      end else begin
        countdown <= countdown - 1;
      end
    end
  end

endmodule
