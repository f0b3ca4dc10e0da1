`timescale 1ns / 1ps

module tb_zk_vit;

  import zk_pkg::*;
  import zk_vit_pkg::*;

  localparam int MAX_WORDS = 200000;
  localparam int MAX_BYTES = 20000;
  localparam int CMD_STEP = 0;
  localparam int CMD_RESTART_QUIET = 1;
  localparam int CMD_RESTART_NOW = 2;
  localparam int CMD_RESET = 3;
  localparam int RESET_CYCLES = 3;
  localparam int SETTLE_CYCLES = 30000;
  localparam int MAX_BLOCKS = 1000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic dp_rst_n;
  logic llr_valid;
  logic llr_ready;
  zk_llr_pair_t llr_data;
  zk_btag_t llr_tag;
  logic [VIT_LAYERS-1:0] restart;
  logic [VIT_LAYERS-1:0] switch_pulse;
  logic byte_valid;
  logic byte_ready;
  logic [7:0] byte_data;
  zk_btag_t byte_tag;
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

  // stimulus and expected bytes from gen.py
  logic [19:0] words[MAX_WORDS];
  int word_count;
  int exp_segment[VIT_LAYERS][MAX_BYTES];
  int exp_value[VIT_LAYERS][MAX_BYTES];
  int exp_frame[VIT_LAYERS][MAX_BYTES];
  int exp_epoch[VIT_LAYERS][MAX_BYTES];
  int exp_count[VIT_LAYERS];
  int layer_rate[VIT_LAYERS];

  task automatic load_files();
    int fd;
    int code;
    logic [19:0] word;
    int layer, segment, value, frame, epoch;
    fd = $fopen("input.txt", "r");
    if (fd == 0) $fatal(1, "cannot open input.txt");
    word_count = 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%h\n", word);
      if (code != 1) break;
      if (word_count >= MAX_WORDS) $fatal(1, "input.txt too long");
      words[word_count] = word;
      word_count++;
    end
    $fclose(fd);
    foreach (exp_count[l]) exp_count[l] = 0;
    fd = $fopen("expect.txt", "r");
    if (fd == 0) $fatal(1, "cannot open expect.txt");
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%d %d %d %d %d\n", layer, segment, value, frame, epoch);
      if (code != 5) break;
      if (layer >= VIT_LAYERS) $fatal(1, "expect.txt names layer %0d", layer);
      exp_segment[layer][exp_count[layer]] = segment;
      exp_value[layer][exp_count[layer]]   = value;
      exp_frame[layer][exp_count[layer]]   = frame;
      exp_epoch[layer][exp_count[layer]]   = epoch;
      exp_count[layer]++;
    end
    $fclose(fd);
    foreach (layer_rate[l]) layer_rate[l] = -1;
    fd = $fopen("rates.txt", "r");
    if (fd == 0) $fatal(1, "cannot open rates.txt");
    for (int l = 0; l < VIT_LAYERS; l++) begin
      if ($fscanf(fd, "%d\n", layer_rate[l]) != 1) break;
    end
    $fclose(fd);
    if (word_count == 0) $fatal(1, "input.txt is empty");
    $display("loaded %0d input words", word_count);
  endtask

  // scoreboard
  int read_index[VIT_LAYERS];
  int segment_now[VIT_LAYERS];
  int switches_due[VIT_LAYERS];
  int switches_done;
  int bytes_checked;
  int frames_checked;

  function automatic bit segment_done(int layer);
    return read_index[layer] >= exp_count[layer]
        || exp_segment[layer][read_index[layer]] != segment_now[layer];
  endfunction

  task automatic check_byte();
    int layer;
    int index;
    layer = int'(byte_tag.layer);
    if (layer >= VIT_LAYERS) $fatal(1, "output byte of layer %0d", layer);
    if (!byte_tag.valid) $fatal(1, "output byte with valid low in its tag");
    if (segment_done(layer)) begin
      $fatal(1, "layer %0d: unexpected byte %02h after %0d bytes", layer, byte_data,
             read_index[layer]);
    end
    index = read_index[layer];
    read_index[layer]++;
    // a stream ended by a switch is followed by the next one with no gap, if there is one
    if (segment_done(layer) && switches_due[layer] > 0) begin
      switches_due[layer]--;
      switches_done++;
      segment_now[layer]++;
    end
    if (int'(byte_data) != exp_value[layer][index] || int'(byte_tag.frame_start) !=
        exp_frame[layer][index] || int'(byte_tag.epoch) != exp_epoch[layer][index]) begin
      $fatal(1,
             "layer %0d byte %0d: got %02h frame %0d epoch %0d, expected %02h frame %0d epoch %0d",
             layer, index, byte_data, byte_tag.frame_start, byte_tag.epoch,
             exp_value[layer][index], exp_frame[layer][index], exp_epoch[layer][index]);
    end
    bytes_checked++;
    frames_checked += int'(byte_tag.frame_start);
  endtask

  task automatic apply_restart(int layer);
    int next;
    // a byte of the layer presented and not taken is withdrawn with the rest
    if (byte_valid && !byte_ready && int'(byte_tag.layer) == layer) held_bytes++;
    // a stream ended by a switch must have left whole before a later restart
    if (switches_due[layer] != 0) begin
      $fatal(1, "layer %0d: restart before the stream ended by a switch had left", layer);
    end
    next = read_index[layer];
    while (next < exp_count[layer] && exp_segment[layer][next] <= segment_now[layer]) next++;
    $display("restart layer %0d: %0d of its bytes dropped", layer, next - read_index[layer]);
    read_index[layer] = next;
    segment_now[layer]++;
  endtask

  longint cycle;
  bit in_reset;

  // occupancy from o_busy
  longint block_start[MAX_BLOCKS];
  longint block_busy[MAX_BLOCKS];
  int blocks;
  bit busy_q;
  longint busy_cycles;

  always @(posedge clk) begin
    if (rst_n && dp_rst_n) begin
      if (busy && !busy_q) begin
        if (blocks >= MAX_BLOCKS) $fatal(1, "too many blocks");
        block_start[blocks] = cycle;
        block_busy[blocks]  = 0;
        blocks++;
      end
      if (busy) begin
        block_busy[blocks-1]++;
        busy_cycles++;
      end
      busy_q <= busy;
    end
  end

  // port trace for the gate-level replay, one line per clock as sampled at the edge
  int trace_fd;
  string trace_file;

  initial begin
    trace_fd = 0;
    if ($value$plusargs("record=%s", trace_file)) begin
      trace_fd = $fopen(trace_file, "w");
      if (trace_fd == 0) $fatal(1, "cannot open %s", trace_file);
    end
  end

  always @(posedge clk) begin
    if (trace_fd != 0) begin
      $fwrite(trace_fd, "%h %h %h %h %h %h %h %h %h %h %h %h %h\n", rst_n, dp_rst_n, llr_valid,
              llr_data, llr_tag, restart, switch_pulse, byte_ready, llr_ready, byte_valid,
              byte_data, byte_tag, busy);
    end
  end

  final begin
    if (trace_fd != 0) $fclose(trace_fd);
  end

  // run
  int in_prob;
  int out_prob;
  longint watchdog;
  int rate_num;
  int rate_den;
  int occupancy_max;
  bit expect_full;
  bit restart_held;
  int held_restarts;
  bit restart_sync;
  int sync_restarts;
  bit restart_trace;
  int trace_restarts;
  int held_bytes;
  int full_cycles;
  int stall_cycles;

  initial begin
    int index;
    int tokens;
    int accumulator;
    logic [19:0] word;
    int command;
    int layer;
    bit in_fire;
    bit out_fire;
    int reset_left;
    int restart_wait;
    bit restart_due;
    bit step_due;
    bit reset_start;
    bit input_done;
    longint done_cycle;
    bit junk_step;
    bit junk_restarted;
    bit junk_skip;
    int junk_layer;
    int junk_wait;
    bit sync_hit;
    bit sync_skip;
    int sync_wait;

    if (!$value$plusargs("in_prob=%d", in_prob)) in_prob = 100;
    if (!$value$plusargs("out_prob=%d", out_prob)) out_prob = 100;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 3000000;
    if (!$value$plusargs("rate_num=%d", rate_num)) rate_num = 0;
    if (!$value$plusargs("rate_den=%d", rate_den)) rate_den = 1;
    if (!$value$plusargs("occupancy_max=%d", occupancy_max)) occupancy_max = 0;
    expect_full = $test$plusargs("expect_full");
    restart_held = $test$plusargs("restart_held");
    held_restarts = 0;
    restart_sync = $test$plusargs("restart_sync");
    sync_restarts = 0;
    restart_trace = $test$plusargs("restart_trace");
    trace_restarts = 0;
    held_bytes = 0;
    sync_hit = 1'b0;
    sync_skip = 1'b0;
    sync_wait = 0;
    junk_step = 1'b0;
    junk_restarted = 1'b0;
    junk_skip = 1'b0;
    junk_layer = 0;
    junk_wait = 0;

    load_files();
    foreach (read_index[l]) begin
      read_index[l]   = 0;
      segment_now[l]  = 0;
      switches_due[l] = 0;
    end
    bytes_checked = 0;
    frames_checked = 0;
    switches_done = 0;
    blocks = 0;
    busy_cycles = 0;
    busy_q = 1'b0;
    full_cycles = 0;
    stall_cycles = 0;

    rst_n = 1'b0;
    dp_rst_n = 1'b0;
    llr_valid = 1'b0;
    llr_data = '0;
    llr_tag = '0;
    restart = '0;
    switch_pulse = '0;
    byte_ready = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    dp_rst_n = 1'b1;

    cycle = 0;
    index = 0;
    tokens = 0;
    accumulator = 0;
    in_fire = 1'b0;
    in_reset = 1'b0;
    reset_left = 0;
    restart_wait = -1;
    input_done = 1'b0;
    done_cycle = 0;
    forever begin
      @(negedge clk);
      cycle++;
      if (cycle > watchdog) begin
        $fatal(1, "watchdog: cycle %0d, input word %0d of %0d, %0d bytes checked", cycle, index,
               word_count, bytes_checked);
      end
      restart = '0;
      switch_pulse = '0;
      reset_start = 1'b0;
      if (in_fire) begin
        llr_valid = 1'b0;
        if (!junk_step) begin
          index++;
        end else begin
          // accepted before the restart met it held: the restart is pulsed as usual
          if (!junk_restarted) begin
            restart_wait = 0;
            junk_skip = 1'b1;
          end
          junk_step = 1'b0;
          junk_restarted = 1'b0;
        end
      end

      // datapath or full reset in mid-traffic, input resumes in the first cycle after it
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) begin
          rst_n = 1'b1;
          dp_rst_n = 1'b1;
          in_reset = 1'b0;
        end
      end

      // paced input for the occupancy measurement
      if (rate_num != 0) begin
        accumulator += rate_num;
        if (accumulator >= rate_den) begin
          accumulator -= rate_den;
          tokens++;
        end
      end

      if (!llr_valid && index < word_count) begin
        word = words[index];
        command = int'(word[19:18]);
        layer = int'(word[17:16]);
        if (command == CMD_RESET) begin
          if (layer == 0) dp_rst_n = 1'b0;
          else rst_n = 1'b0;
          in_reset = 1'b1;
          reset_start = 1'b1;
          reset_left = RESET_CYCLES;
          index++;
          $display("%s reset at cycle %0d", layer == 0 ? "datapath" : "full", cycle);
        end else if (command == CMD_RESTART_NOW && word[15]) begin
          // a switch takes effect in-band, at the layer's next frame-start step
          switch_pulse[layer] = 1'b1;
          switches_due[layer]++;
          index++;
        end else if (command == CMD_RESTART_NOW && restart_wait != 0) begin
          // optional wait in clocks, from the low bits of the command
          restart_wait = (restart_wait < 0) ? int'(word[15:0]) : restart_wait - 1;
        end
        restart_due = (command == CMD_RESTART_NOW && !word[15] && restart_wait == 0)
            || (command == CMD_RESTART_QUIET && segment_done(layer));
        sync_hit = 1'b0;
        if (restart_due && (restart_sync || restart_trace) && command == CMD_RESTART_NOW &&
            !sync_skip) begin
          // the restart waits for a 0x47 of its layer presented on the output, and meets it
          // held, or until a traceback of its layer is reading survivors
          if (restart_sync && byte_valid && int'(byte_tag.layer) == layer &&
              byte_data == 8'h47) begin
            sync_hit = 1'b1;
          end else if (restart_trace && !dut.trace_idle && int'(dut.trace_layer) == layer &&
                       int'(dut.u_trace.state_r) == 2) begin
            trace_restarts++;
          end else if (segment_done(layer) || ++sync_wait > 200000) begin
            sync_skip = 1'b1;
          end else begin
            restart_due = 1'b0;
          end
        end
        step_due = (command == CMD_STEP) && (rate_num == 0 || tokens > 0) &&
            ($urandom_range(99) < in_prob);
        if (restart_due && restart_held && command == CMD_RESTART_NOW && !junk_skip) begin
          // one more step of the old stream, offered when the layer's input is held, so that
          // the restart meets it there
          if (dut.ring_full[layer] || dut.ring_reading[layer]) begin
            junk_step = 1'b1;
            junk_layer = layer;
            junk_wait = 0;
            llr_valid = 1'b1;
            llr_tag = '0;
            llr_tag.layer = zk_layer_e'(layer);
            llr_tag.valid = 1'b1;
            llr_data.g1 = 4'sd5;
            llr_data.g2 = -4'sd5;
            restart_wait = -1;
          end else if (++junk_wait > 50000) begin
            junk_skip = 1'b1;
          end
        end else if (restart_due) begin
          restart[layer] = 1'b1;
          restart_wait   = -1;
          junk_skip      = 1'b0;
          sync_skip      = 1'b0;
          sync_wait      = 0;
          index++;
        end else if (step_due) begin
          llr_valid = 1'b1;
          llr_tag.layer = zk_layer_e'(word[17:16]);
          llr_tag.frame_start = word[15];
          llr_tag.epoch = word[14:11];
          llr_tag.valid = word[10];
          llr_data.g1 = word[7:4];
          llr_data.g2 = word[3:0];
          if (rate_num != 0) tokens--;
        end
      end
      byte_ready = $urandom_range(99) < out_prob;
      if (sync_hit) begin
        byte_ready = 1'b0;
        sync_restarts++;
      end

      #1;
      in_fire  = llr_valid && llr_ready;
      if (junk_step && !junk_restarted && !llr_ready) begin
        restart[junk_layer] = 1'b1;
        junk_restarted = 1'b1;
        held_restarts++;
        index++;
      end
      out_fire = byte_valid && byte_ready;
      if (llr_valid && !llr_ready) stall_cycles++;
      if (|dut.ring_full) full_cycles++;
      if (out_fire) check_byte();
      for (int l = 0; l < VIT_LAYERS; l++) begin
        if (restart[l] || reset_start) apply_restart(l);
      end
      if (in_reset && !reset_start && (llr_ready || byte_valid)) begin
        $fatal(1, "stream port active in reset");
      end

      // finish once every expected byte arrived and the output stayed quiet
      if (!input_done && index >= word_count && !llr_valid) begin
        input_done = 1'b1;
      end
      if (input_done && done_cycle == 0) begin
        bit all_read;
        all_read = 1'b1;
        for (int l = 0; l < VIT_LAYERS; l++) begin
          if (read_index[l] < exp_count[l]) all_read = 1'b0;
        end
        if (all_read) done_cycle = cycle;
      end
      if (done_cycle != 0 && cycle - done_cycle > SETTLE_CYCLES) break;
      if (done_cycle != 0 && cycle - done_cycle > SETTLE_CYCLES - 1000 && busy) begin
        $fatal(1, "decoder busy with no complete block left");
      end
    end

    $display("%0d bytes checked, %0d with frame start, %0d cycles, %0d input stall cycles",
             bytes_checked, frames_checked, cycle, stall_cycles);
    foreach (switches_due[l]) begin
      if (switches_due[l] != 0) $fatal(1, "layer %0d: a switched stream was not followed", l);
    end
    if (switches_done != 0) $display("%0d streams ended by a switch and decoded whole", switches_done);
    if (bytes_checked == 0) $fatal(1, "no bytes checked");
    if (expect_full) begin
      $display("ring full in %0d cycles", full_cycles);
      if (full_cycles == 0) $fatal(1, "no ring ever filled");
    end
    if (restart_held) begin
      $display("%0d restarts met a held step of their layer", held_restarts);
      if (held_restarts == 0) $fatal(1, "no restart met a held step");
    end
    if (restart_sync) begin
      $display("%0d restarts met a presented 0x47 of their layer", sync_restarts);
      if (sync_restarts == 0) $fatal(1, "no restart met a presented 0x47");
    end
    if (restart_trace) begin
      $display("%0d restarts met a traceback of their layer", trace_restarts);
      if (trace_restarts == 0) $fatal(1, "no restart met a traceback");
    end
    $display("%0d presented bytes withdrawn by a restart", held_bytes);
    if (occupancy_max != 0) report_occupancy();
    $display("TEST PASSED");
    $finish;
  end

  // steady state: busy clocks of blocks 1 to N-2 over the launch interval of blocks 1 to N-1
  task automatic report_occupancy();
    longint busy_sum;
    longint span;
    real occupancy;
    real overhead;
    if (blocks < 4) $fatal(1, "occupancy: only %0d blocks", blocks);
    busy_sum = 0;
    for (int b = 1; b < blocks - 1; b++) busy_sum += block_busy[b];
    span = block_start[blocks-1] - block_start[1];
    occupancy = real'(busy_sum) / real'(span);
    overhead = real'(busy_sum) / real'(blocks - 2) - real'(VIT_BLOCK_STEPS * 32 / VIT_BUTTERFLIES);
    $display("occupancy %0.2f%% over %0d blocks (%0d clocks), %0.1f overhead clocks per block",
             100.0 * occupancy, blocks - 2, span, overhead);
    $display("input rate %0d/%0d steps per clock", rate_num, rate_den);
    if (occupancy * 1000.0 > real'(occupancy_max)) begin
      $fatal(1, "occupancy %0.2f%% above the limit of %0.1f%%", 100.0 * occupancy,
             real'(occupancy_max) / 10.0);
    end
  endtask

  // cover points
  covergroup cg_rate_erased with function sample (int rate, logic erased);
    rate_in: coverpoint rate {bins value[] = {[0 : 4]};}
    erased_in: coverpoint erased {bins erased = {1'b1};}
    rate_erased: cross rate_in, erased_in;
  endgroup

  cg_rate_erased rate_erased_cover = new;

  // a zero soft bit is an erasure; only the depunctured stream of rate 1/2 has none
  always @(posedge clk) begin
    if (rst_n && dp_rst_n && llr_valid && llr_ready && llr_tag.valid &&
        int'(llr_tag.layer) < VIT_LAYERS && layer_rate[int'(llr_tag.layer)] >= 0) begin
      rate_erased_cover.sample(layer_rate[int'(llr_tag.layer)], llr_data.g1 == '0 || llr_data.g2 == '0);
    end
  end

  zk_reset_cover u_reset_cover (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_dp_rst_n(dp_rst_n),
      .i_traffic (llr_valid)
  );

endmodule
