module tb_zk_demap;
  import zk_pkg::*;

  localparam int LAYERS = zk_build_pkg::LAYERS;
  localparam int MAX_OPS = 40000;
  localparam int MAX_STEPS = 60000;
  localparam int FIELDS = 9;
  localparam int STEP_FIELDS = 11;

  localparam int OP_CELL = 0;
  localparam int OP_RESTART = 1;
  localparam int OP_DP_RESET = 2;
  localparam int OP_PARAM = 3;
  localparam int OP_TABLE = 4;
  localparam int OP_IDLE = 5;
  localparam int OP_FULL_RESET = 6;
  localparam int OP_MODE = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dp_rst_n = 1'b0;

  logic cell_valid;
  logic cell_ready;
  zk_cell_t cell_data;
  zk_btag_t cell_tag;
  logic llr_valid;
  logic llr_ready;
  zk_llr_pair_t llr_data;
  zk_btag_t llr_tag;
  zk_param_set_t [1:0] param_sets;
  zk_mode_e mode;
  logic [LAYERS-1:0] layer_restart;
  zk_tbus_req_t tbus_req;
  zk_tbus_rsp_t tbus_rsp;
  logic [LAYERS-1:0] running;

  zk_demap dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_dp_rst_n     (dp_rst_n),
      .i_test_mode    (1'b0),
      .i_cell_valid   (cell_valid),
      .o_cell_ready   (cell_ready),
      .i_cell_data    (cell_data),
      .i_cell_tag     (cell_tag),
      .o_llr_valid    (llr_valid),
      .i_llr_ready    (llr_ready),
      .o_llr_data     (llr_data),
      .o_llr_tag      (llr_tag),
      .i_param_sets   (param_sets),
      .i_mode         (mode),
      .i_layer_restart(layer_restart),
      .i_tbus_req     (tbus_req),
      .o_tbus_rsp     (tbus_rsp),
      .o_running      (running)
  );

  always #1 clk = ~clk;

  // stimulus and expected steps
  longint ops[MAX_OPS][FIELDS];
  int op_count;
  int steps[MAX_STEPS][STEP_FIELDS];
  int step_count;
  int queue[LAYERS][$];

  initial begin
    int fd;
    int code;
    longint word[FIELDS];
    int field[STEP_FIELDS];
    fd = $fopen("input.txt", "r");
    if (fd == 0) $fatal(1, "cannot open input.txt");
    op_count = 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d\n",
          word[0],
          word[1],
          word[2],
          word[3],
          word[4],
          word[5],
          word[6],
          word[7],
          word[8]
      );
      if (code != FIELDS) break;
      if (op_count >= MAX_OPS) $fatal(1, "input.txt too long");
      for (int k = 0; k < FIELDS; k++) ops[op_count][k] = word[k];
      op_count++;
    end
    $fclose(fd);
    fd = $fopen("expect.txt", "r");
    if (fd == 0) $fatal(1, "cannot open expect.txt");
    step_count = 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d\n",
          field[0],
          field[1],
          field[2],
          field[3],
          field[4],
          field[5],
          field[6],
          field[7],
          field[8],
          field[9],
          field[10]
      );
      if (code != STEP_FIELDS) break;
      if (step_count >= MAX_STEPS) $fatal(1, "expect.txt too long");
      if (field[0] >= LAYERS) $fatal(1, "expect.txt names layer %0d", field[0]);
      for (int k = 0; k < STEP_FIELDS; k++) steps[step_count][k] = field[k];
      queue[field[0]].push_back(step_count);
      step_count++;
    end
    $fclose(fd);
    if (op_count == 0) $fatal(1, "input.txt is empty");
  end

  // plusargs
  int in_prob;
  int out_prob;
  longint watchdog;
  int max_cpc;
  initial begin
    if (!$value$plusargs("in_prob=%d", in_prob)) in_prob = 80;
    if (!$value$plusargs("out_prob=%d", out_prob)) out_prob = 70;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 2000000;
    if (!$value$plusargs("max_cpc=%d", max_cpc)) max_cpc = 0;
  end

  longint cycle = 0;
  always @(negedge clk) begin
    cycle = cycle + 1;
    if (cycle > watchdog) $fatal(1, "watchdog at cycle %0d", cycle);
  end

  // output side
  int checked = 0;
  int hard_checked = 0;
  int killed_seen = 0;
  int markers_seen = 0;
  int optional_skipped = 0;

  function automatic int llr_int(zk_llr_t value);
    return int'(value);
  endfunction

  task automatic compare(int index);
    int e_g1;
    int e_g2;
    e_g1 = steps[index][3];
    e_g2 = steps[index][4];
    if (int'(llr_tag.frame_start) != steps[index][1] || int'(llr_tag.epoch) != steps[index][2] ||
        int'(llr_tag.frame) != steps[index][9] || llr_int(
            llr_data.g1
        ) != e_g1 || llr_int(
            llr_data.g2
        ) != e_g2) begin
      $fatal(
          1,
          "step %0d layer %0d: got fs %0d frame %0d epoch %0d g1 %0d g2 %0d, expected fs %0d frame %0d epoch %0d g1 %0d g2 %0d",
          index, llr_tag.layer, llr_tag.frame_start, llr_tag.frame, llr_tag.epoch, llr_int(
          llr_data.g1), llr_int(llr_data.g2), steps[index][1], steps[index][9], steps[index][2],
          e_g1, e_g2);
    end
    // hard decisions against the coded bits
    if (steps[index][6] != 0) begin
      if (llr_int(llr_data.g1) != 0) begin
        if (int'(llr_int(llr_data.g1) < 0) != steps[index][7])
          $fatal(
              1,
              "step %0d: g1 %0d against coded bit %0d",
              index,
              llr_int(
                  llr_data.g1
              ),
              steps[index][7]
          );
        hard_checked++;
      end
      if (llr_int(llr_data.g2) != 0) begin
        if (int'(llr_int(llr_data.g2) < 0) != steps[index][8])
          $fatal(
              1,
              "step %0d: g2 %0d against coded bit %0d",
              index,
              llr_int(
                  llr_data.g2
              ),
              steps[index][8]
          );
        hard_checked++;
      end
    end
  endtask

  // ready and the check of the transfer at the next edge
  always @(negedge clk) begin
    llr_ready = ($urandom_range(99) < out_prob);
    if (rst_n && dp_rst_n && llr_valid && llr_ready) begin
      int layer;
      int index;
      layer = int'(llr_tag.layer);
      if (layer >= LAYERS)
        $fatal(
            1,
            "output step of layer %0d count %0d rd %0d wr %0d",
            layer,
            dut.u_punct.count_r,
            dut.u_punct.rd_ptr_r,
            dut.u_punct.wr_ptr_r
        );
      if (!llr_tag.valid && queue[layer].size() != 0 && steps[queue[layer][0]][10] == 0) begin
        // end-of-stream marker of a layer that stopped at a frame start
        index = queue[layer].pop_front();
        if (!llr_tag.frame_start || int'(llr_tag.epoch) != steps[index][2] ||
            int'(llr_tag.frame) != steps[index][9])
          $fatal(1, "layer %0d: end marker with fs %0d epoch %0d frame %0d, expected epoch %0d frame %0d",
                 layer, llr_tag.frame_start, llr_tag.epoch, llr_tag.frame, steps[index][2],
                 steps[index][9]);
        markers_seen++;
      end else if (!llr_tag.valid) begin
        // a step invalidated by a restart must be one the model allows to vanish
        if (queue[layer].size() == 0 || steps[queue[layer][0]][5] == 0)
          $fatal(1, "layer %0d: invalid step where a kept step is due", layer);
        index = queue[layer].pop_front();
        killed_seen++;
      end else begin
        if (queue[layer].size() == 0) $fatal(1, "layer %0d: step not expected", layer);
        // the first step of a new start ends the steps that may vanish
        if (llr_tag.frame_start) begin
          while (queue[layer].size() != 0 && steps[queue[layer][0]][5] != 0 &&
                 (steps[queue[layer][0]][1] == 0 || steps[queue[layer][0]][10] == 0)) begin
            void'(queue[layer].pop_front());
            optional_skipped++;
          end
        end
        if (queue[layer].size() == 0) $fatal(1, "layer %0d: step not expected", layer);
        index = queue[layer].pop_front();
        compare(index);
        checked++;
      end
    end
  end

  // table bus
  task automatic table_access(longint write, longint table_id, longint index, longint data,
                              longint exp_err, longint exp_rdata, int max_wait = 2000);
    int waited = 0;
    tbus_req.valid = 1'b1;
    tbus_req.write = write[0];
    tbus_req.table_id = zk_table_e'(table_id[3:0]);
    tbus_req.index = index[TABLE_INDEX_W-1:0];
    tbus_req.wdata = data[31:0];
    @(negedge clk);
    while (!tbus_rsp.ack) begin
      waited++;
      if (waited > max_wait) $fatal(1, "table request without ack after %0d clocks", waited);
      @(negedge clk);
    end
    if (int'(tbus_rsp.err) != int'(exp_err) || longint'(tbus_rsp.rdata) != exp_rdata)
      $fatal(
          1,
          "table %0d index %0d write %0d: err %0d rdata %0d, expected %0d %0d",
          table_id,
          index,
          write,
          tbus_rsp.err,
          tbus_rsp.rdata,
          exp_err,
          exp_rdata
      );
    tbus_req.valid = 1'b0;
    @(negedge clk);
    if (tbus_rsp.ack) $fatal(1, "second ack");
  endtask

  // writes to the 64QAM table while layer A streams 64QAM are refused within a cell interval
  int stream_writes;
  int stream_writes_done = 0;
  initial begin
    if (!$value$plusargs("stream_writes=%d", stream_writes)) stream_writes = 0;
    if (stream_writes > 0) begin
      wait (running[0] && first_accept >= 0);
      for (int k = 0; k < stream_writes; k++) begin
        repeat ($urandom_range(200, 50)) @(negedge clk);
        table_access(1, longint'(TABLE_QAM64_DELAY), 0, 0, 1, 0, 16);
        stream_writes_done++;
      end
    end
  end

  // resets hold both stream ports quiet
  always @(negedge clk) begin
    if ((!rst_n || !dp_rst_n) && (cell_ready || llr_valid))
      $fatal(1, "stream port active in reset");
  end

  // transfers seen at the clock edge
  logic in_fire = 1'b0;
  always @(posedge clk) in_fire <= cell_valid && cell_ready;

  // driver
  longint first_accept = -1;
  longint last_accept = 0;
  int accepted = 0;

  initial begin
    bit force_next;
    cell_valid = 1'b0;
    cell_data = '0;
    cell_tag = '0;
    param_sets = '0;
    mode = MODE_1;
    layer_restart = '0;
    tbus_req = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    dp_rst_n = 1'b1;
    force_next = 1'b1;
    for (int n = 0; n < op_count; n++) begin
      case (int'(ops[n][0]))
        OP_CELL: begin
          if (!force_next) begin
            while ($urandom_range(99) >= in_prob) @(negedge clk);
          end
          force_next = 1'b0;
          cell_valid = 1'b1;
          cell_tag.layer = zk_layer_e'(ops[n][1][1:0]);
          cell_tag.frame_start = ops[n][2][0];
          cell_tag.epoch = ops[n][3][3:0];
          cell_tag.frame = ops[n][8][FRAME_W-1:0];
          cell_tag.valid = ops[n][4][0];
          cell_data.i = ops[n][5][7:0];
          cell_data.q = ops[n][6][7:0];
          cell_data.csi = ops[n][7][3:0];
          @(negedge clk);
          while (!in_fire) @(negedge clk);
          if (first_accept < 0 && running != '0) first_accept = cycle;
          if (first_accept >= 0) begin
            last_accept = cycle;
            accepted++;
          end
          cell_valid = 1'b0;
          cell_data  = zk_cell_t'($urandom);
          cell_tag   = zk_btag_t'($urandom);
        end
        OP_RESTART: begin
          layer_restart[int'(ops[n][1])] = 1'b1;
          @(negedge clk);
          layer_restart = '0;
        end
        OP_DP_RESET, OP_FULL_RESET: begin
          if (ops[n][0] == OP_DP_RESET) dp_rst_n = 1'b0;
          else rst_n = 1'b0;
          repeat (int'(ops[n][1])) @(negedge clk);
          dp_rst_n = 1'b1;
          rst_n = 1'b1;
          force_next = 1'b1;
        end
        OP_PARAM: begin
          param_sets[int'(ops[n][1])].layer[int'(ops[n][2])].modulation = zk_mod_e'(ops[n][3][2:0]);
          param_sets[int'(ops[n][1])].layer[int'(ops[n][2])].rate = zk_rate_e'(ops[n][4][2:0]);
          param_sets[int'(ops[n][1])].layer[int'(ops[n][2])].segments = ops[n][5][3:0];
        end
        OP_TABLE: table_access(ops[n][1], ops[n][2], ops[n][3], ops[n][4], ops[n][5], ops[n][6]);
        OP_IDLE:  repeat (int'(ops[n][1])) @(negedge clk);
        OP_MODE:  mode = zk_mode_e'(ops[n][1][1:0]);
        default:  $fatal(1, "unknown command %0d", ops[n][0]);
      endcase
    end

    // drain
    begin
      int left;
      int idle = 0;
      while (idle < 200) begin
        @(negedge clk);
        left = 0;
        for (int k = 0; k < LAYERS; k++) begin
          foreach (queue[k][i]) if (steps[queue[k][i]][5] == 0) left++;
        end
        if (left == 0) idle++;
      end
    end
    if (checked == 0) $fatal(1, "no step checked");
    if (stream_writes_done != stream_writes)
      $fatal(1, "%0d of %0d writes during traffic done", stream_writes_done, stream_writes);
    for (int k = 0; k < LAYERS; k++) begin
      foreach (queue[k][i]) begin
        if (steps[queue[k][i]][5] == 0) $fatal(1, "layer %0d: step %0d never came", k, queue[k][i]);
      end
    end
    begin
      int hard_expected = 0;
      for (int s = 0; s < step_count; s++) if (steps[s][6] != 0) hard_expected++;
      if (hard_expected > 0 && 2 * hard_checked < hard_expected)
        $fatal(
            1, "only %0d hard decisions checked for %0d coded steps", hard_checked, hard_expected
        );
    end
    $display("steps checked %0d, hard decisions checked %0d, invalidated %0d, vanished %0d, end markers %0d",
             checked, hard_checked, killed_seen, optional_skipped, markers_seen);
    if ($test$plusargs("expect_markers") && markers_seen == 0) $fatal(1, "no end marker seen");
    if (accepted > 1) begin
      real cpc;
      cpc = real'(last_accept - first_accept) / real'(accepted - 1);
      $display("clocks per cell %0.3f over %0d cells of running layers", cpc, accepted);
      if (max_cpc > 0 && cpc * 100.0 > real'(max_cpc))
        $fatal(1, "clocks per cell %0.3f above %0.2f", cpc, real'(max_cpc) / 100.0);
    end
    $display("TEST PASSED");
    $finish;
  end

  // cover points
  covergroup cg_demap_rate_erased with function sample (zk_rate_e rate, logic erased);
    rate_in: coverpoint rate {bins value[] = {RATE_1_2, RATE_2_3, RATE_3_4, RATE_5_6, RATE_7_8};}
    erased_in: coverpoint erased {bins erased = {1'b1};}
    rate_erased: cross rate_in, erased_in;
  endgroup

  cg_demap_rate_erased rate_erased_cover = new;

  // an erasure is a cell with CSI 0
  always @(posedge clk) begin
    if (rst_n && dp_rst_n && cell_valid && cell_ready && cell_tag.valid &&
        int'(cell_tag.layer) < LAYERS_MAX) begin
      rate_erased_cover.sample(param_sets[cell_tag.epoch[0]].layer[int'(cell_tag.layer)].rate,
                               cell_data.csi == '0);
    end
  end

  zk_reset_cover u_reset_cover (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_dp_rst_n(dp_rst_n),
      .i_traffic (cell_valid)
  );

endmodule
