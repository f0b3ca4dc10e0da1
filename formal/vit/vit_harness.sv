module vit_harness
  import zk_pkg::*;
  import zk_vit_pkg::*;
(
    input logic i_clk,

    // free choices, held from the first cycle where marked
    input logic                               i_dp_rst_n,
    input logic                               i_present,
    input zk_llr_pair_t                       i_llr_data,
    input logic         [                1:0] i_layer,
    input logic                               i_step_valid,
    input logic                               i_frame_start,
    input logic         [                2:0] i_restart,
    input logic         [                2:0] i_switch,
    input logic                               i_byte_ready,
    input logic         [                1:0] i_watch_layer,
    input logic         [VIT_SURV_ADDR_W-1:0] i_watch_surv,
    input logic         [   VIT_BYTE_IDX_W:0] i_watch_byte
);

  localparam int JOB_W = 4;
  localparam int GEN_W = 3;

  // reset for two clocks, then free datapath resets
  logic [1:0] step = 2'd0;
  logic rst_n;
  logic dp_rst_n;
  logic unit_rst_n;

  always_ff @(posedge i_clk) begin
    if (step != 2'd3) step <= step + 2'd1;
  end

  assign rst_n = (step >= 2'd2);
  assign dp_rst_n = rst_n && i_dp_rst_n;
  assign unit_rst_n = rst_n && dp_rst_n;

  // held choices
  logic [1:0] watch_layer_r;
  logic [VIT_SURV_ADDR_W-1:0] watch_surv_r;
  logic [VIT_BYTE_IDX_W:0] watch_byte_r;

  always_ff @(posedge i_clk) begin
    if (step == 2'd0) begin
      watch_layer_r <= i_watch_layer;
      watch_surv_r  <= i_watch_surv;
      watch_byte_r  <= i_watch_byte;
    end
  end

  always_comb begin
    if (step != 2'd0) assume (watch_layer_r != 2'd3);
  end

  // input steps held until taken
  logic in_valid_r;
  zk_llr_pair_t in_data_r;
  zk_btag_t in_tag_r;
  logic llr_ready;
  logic byte_valid;
  logic [7:0] byte_data;
  zk_btag_t byte_tag;
  logic busy;

  always_ff @(posedge i_clk) begin
    if (!unit_rst_n) begin
      in_valid_r <= 1'b0;
    end else if (!in_valid_r || llr_ready) begin
      in_valid_r <= i_present;
      in_data_r <= i_llr_data;
      in_tag_r.layer <= zk_layer_e'(i_layer);
      in_tag_r.frame_start <= i_frame_start;
      in_tag_r.frame <= '0;
      in_tag_r.epoch <= '0;
      in_tag_r.valid <= i_step_valid;
    end
  end

  always_comb begin
    assume (i_layer != 2'd3);
  end

`ifdef VIT_FORMAL_CUT
  // The rings' outputs are cut to free values, and a launched block ends inside the survivor
  // bank, which the task without the cut proves of the rings.
  always_comb begin
    if (u_dut.launch) assume (u_dut.launch_block.last_addr <= VIT_SURV_ADDR_W'(VIT_SURV_WORDS - 1));
  end
`else
  // at most one ended stream per layer, as the switch source guarantees
  always_comb begin
    for (int l = 0; l < 3; l++) begin
      if (i_switch[l]) assume (!u_dut.switch_armed_r[l]);
    end
    if (i_switch[0]) assume (!u_dut.g_layer[0].u_ring.ending_r);
    if (i_switch[1]) assume (!u_dut.g_layer[1].u_ring.ending_r);
    if (i_switch[2]) assume (!u_dut.g_layer[2].u_ring.ending_r);
  end
`endif

  zk_vit u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_dp_rst_n  (dp_rst_n),
      .i_llr_valid (in_valid_r),
      .o_llr_ready (llr_ready),
      .i_llr_data  (in_data_r),
      .i_llr_tag   (in_tag_r),
      .i_restart   (i_restart),
      .i_switch    (i_switch),
      .o_byte_valid(byte_valid),
      .i_byte_ready(i_byte_ready),
      .o_byte_data (byte_data),
      .o_byte_tag  (byte_tag),
      .o_busy      (busy)
  );

  // stream generation of each layer, moved on by its restarts
  logic [GEN_W-1:0] gen_r[3];

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < 3; l++) begin
      if (!unit_rst_n) begin
        gen_r[l] <= '0;
      end else if (i_restart[l]) begin
        gen_r[l] <= gen_r[l] + 1'b1;
      end
    end
  end

  // jobs: number, layer and generation of the block in the acs engine
  logic launch;
  logic [1:0] launch_layer;
  logic [JOB_W-1:0] jobs_r;
  logic [JOB_W-1:0] job_r;
  logic [1:0] job_layer_r;
  logic [GEN_W-1:0] job_gen_r;

  assign launch = u_dut.launch;

  always_comb begin
    launch_layer = 2'd0;
    for (int l = 0; l < 3; l++) begin
      if (u_dut.ring_launch[l]) launch_layer = 2'(l);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!unit_rst_n) begin
      jobs_r <= '0;
      job_r <= '0;
      job_layer_r <= '0;
      job_gen_r <= '0;
    end else if (launch) begin
      jobs_r <= jobs_r + 1'b1;
      job_r <= jobs_r;
      job_layer_r <= launch_layer;
      job_gen_r <= gen_r[launch_layer];
    end
  end

  // traceback's job
  logic [JOB_W-1:0] trace_job_r;
  logic [1:0] trace_layer_r;
  logic [GEN_W-1:0] trace_gen_r;
  logic [JOB_W-1:0] best_job_r;

  always_ff @(posedge i_clk) begin
    if (!unit_rst_n) begin
      trace_job_r <= '0;
      trace_layer_r <= '0;
      trace_gen_r <= '0;
      best_job_r <= '0;
    end else begin
      if (u_dut.acs_done) best_job_r <= job_r;
      if (u_dut.trace_start) begin
        trace_job_r   <= job_r;
        trace_layer_r <= job_layer_r;
        trace_gen_r   <= job_gen_r;
      end
    end
  end

  // path metrics: a bank read by the acs was written by the same job
  localparam logic [2:0] ACS_RUN = 3'd3;
  localparam logic [2:0] ACS_SCAN = 3'd5;
  logic [1:0] metric_fresh_r;
  logic metric_read;
  logic metric_bank;

  assign metric_read = (u_dut.u_acs.state_r == ACS_RUN && !u_dut.u_acs.first_step_r) ||
      (u_dut.u_acs.state_r == ACS_SCAN);
  assign metric_bank = (u_dut.u_acs.state_r == ACS_SCAN) ? u_dut.u_acs.final_bank_r :
      u_dut.u_acs.read_bank_r;

  always_ff @(posedge i_clk) begin
    if (!unit_rst_n || launch) begin
      metric_fresh_r <= '0;
    end else if (u_dut.u_acs.acs_valid_r) begin
      metric_fresh_r[u_dut.u_acs.acs_bank_r] <= 1'b1;
    end
  end

  // survivors: the watched word of each bank, with the job that wrote it
  logic [1:0] surv_valid_r;
  logic [JOB_W-1:0] surv_job_r[2];
  logic surv_write;
  logic surv_read;

  assign surv_write = u_dut.acs_surv_write && (u_dut.acs_surv_addr == watch_surv_r);
  assign surv_read  = u_dut.trace_surv_read && (u_dut.trace_surv_addr == watch_surv_r);

  always_ff @(posedge i_clk) begin
    if (!unit_rst_n) begin
      surv_valid_r  <= '0;
      surv_job_r[0] <= '0;
      surv_job_r[1] <= '0;
    end else if (surv_write) begin
      surv_valid_r[u_dut.acs_bank_r] <= 1'b1;
      surv_job_r[u_dut.acs_bank_r]   <= job_r;
    end
  end

  // where the acs engine stands against the watched word
  localparam logic [VIT_SURV_ADDR_W-1:0] LAST_ADDR = VIT_SURV_ADDR_W'(VIT_SURV_WORDS - 1);
  localparam logic [VIT_STEP_W-1:0] WARMUP = VIT_STEP_W'(VIT_WARMUP_STEPS);
  logic acs_running;
  logic acs_past;
  logic [VIT_STEP_W-1:0] watch_step;
  logic surv_pending;
  logic surv_written;

  assign acs_running = (u_dut.u_acs.state_r == 3'd3);
  assign acs_past = (u_dut.u_acs.state_r >= 3'd4) && (u_dut.u_acs.state_r <= 3'd6);
  assign watch_step = WARMUP + VIT_STEP_W'(watch_surv_r);
  assign surv_pending = (u_dut.u_acs.acs_valid_r && u_dut.u_acs.acs_last_r &&
      u_dut.u_acs.acs_step_r == watch_step) ||
      (u_dut.u_acs.surv_write_r && u_dut.u_acs.surv_addr_r == watch_surv_r);
  assign surv_written = !surv_pending && watch_surv_r <= LAST_ADDR &&
      ((acs_running && watch_step < u_dut.u_acs.step_r) ||
       (acs_past && watch_step <= u_dut.u_acs.last_step_r));

  // output buffer: the watched byte, the job that wrote it and the job of each half's block
  logic byte_write;
  logic byte_drain;
  logic buffer_valid_r;
  logic [JOB_W-1:0] buffer_job_r;
  logic [1:0] buffer_layer_r;
  logic [GEN_W-1:0] buffer_gen_r;
  logic [JOB_W-1:0] half_job_r[2];

  assign byte_write = u_dut.trace_byte_write &&
      ({u_dut.u_out.fill_half_r, u_dut.trace_byte_index} == watch_byte_r);
  assign byte_drain = u_dut.u_out.drain_read &&
      ({u_dut.u_out.drain_half_r, u_dut.u_out.drain_index_r} == watch_byte_r);

  always_ff @(posedge i_clk) begin
    if (!unit_rst_n) begin
      buffer_valid_r <= 1'b0;
      buffer_job_r   <= '0;
      buffer_layer_r <= '0;
      buffer_gen_r   <= '0;
      half_job_r[0]  <= '0;
      half_job_r[1]  <= '0;
    end else begin
      if (byte_write) begin
        buffer_valid_r <= 1'b1;
        buffer_job_r   <= trace_job_r;
        buffer_layer_r <= trace_layer_r;
        buffer_gen_r   <= trace_gen_r;
      end
      if (u_dut.trace_commit) half_job_r[u_dut.u_out.fill_half_r] <= trace_job_r;
    end
  end

  // generation of the block in each half
  logic [GEN_W-1:0] half_gen_r[2];
  logic drain_half;
  logic [1:0] drain_layer;

  assign drain_half  = u_dut.u_out.drain_half_r;
  assign drain_layer = u_dut.u_out.half_block_r[drain_half].layer;

  always_ff @(posedge i_clk) begin
    if (!unit_rst_n) begin
      half_gen_r[0] <= '0;
      half_gen_r[1] <= '0;
    end else if (u_dut.trace_commit) begin
      half_gen_r[u_dut.u_out.fill_half_r] <= trace_gen_r;
    end
  end

  // the watched byte on its way out
  logic watch_pending_r;
  logic watch_out_r;
  logic [1:0] out_layer_r;
  logic out_taken;

  assign out_taken = byte_valid && i_byte_ready;

  always_ff @(posedge i_clk) begin
    if (!unit_rst_n) begin
      watch_pending_r <= 1'b0;
      watch_out_r <= 1'b0;
      out_layer_r <= '0;
    end else begin
      watch_pending_r <= byte_drain;
      if (u_dut.u_out.pending_r) begin
        watch_out_r <= watch_pending_r && !u_dut.u_out.pending_dropped;
        if (watch_pending_r) out_layer_r <= buffer_layer_r;
      end else if (out_taken) begin
        watch_out_r <= 1'b0;
      end
    end
  end

  // rounds of other layers' blocks while the watched layer waits with a complete block
  logic waiting;
  logic [1:0] wait_blocks_r;

  assign waiting = u_dut.ring_eligible[watch_layer_r] &&
      !(busy && u_dut.job_select_r[watch_layer_r]);

  always_ff @(posedge i_clk) begin
    if (!unit_rst_n || !waiting || u_dut.ring_launch[watch_layer_r]) begin
      wait_blocks_r <= '0;
    end else if (launch && wait_blocks_r != 2'd3) begin
      wait_blocks_r <= wait_blocks_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (unit_rst_n) begin
`ifdef VIT_FORMAL_REACH
      // a byte must reach the buffer's drain with the rings cut, so this build must fail
      assert (!u_dut.u_out.drain_read);
`elsif VIT_FORMAL_TIGHT
      // two other layers' blocks must be able to go first, so this build must fail
      assert (wait_blocks_r <= 2'd1);
`elsif VIT_FORMAL_SANITY
      // the acs must read a watched layer's llrs within the depth, so this build must fail
      assert (!(u_dut.acs_llr_read && job_layer_r == watch_layer_r));
`elsif VIT_FORMAL_WAIT
      assert (wait_blocks_r <= 2'd2);

      // after one other block the pointer has left the watched layer, after two it sits just
      // before it
      assert (u_dut.last_served_r != 2'd3);
      if (wait_blocks_r != '0) assert (u_dut.last_served_r != watch_layer_r);
      if (wait_blocks_r == 2'd2) begin
        assert (watch_layer_r == ((u_dut.last_served_r == 2'd2) ? 2'd0 : u_dut.last_served_r + 1'b1));
      end
`elsif VIT_FORMAL_OWNERS
      // a survivor word is read only by the traceback of the job that wrote it
      if (surv_read) assert (surv_valid_r[u_dut.trace_surv_bank]);
      if (surv_read) assert (surv_job_r[u_dut.trace_surv_bank] == trace_job_r);

      // the acs engine runs exactly while the scheduler holds a job, whose bank has the watched
      // word from its step on, and traceback reads the other bank, written by its own job
      assert ((u_dut.sched_r == 2'd1) == (u_dut.u_acs.state_r != 3'd0));
      if (u_dut.sched_r != 2'd0) assert (u_dut.job_block_r.last_addr <= LAST_ADDR);
      if (u_dut.sched_r == 2'd1) begin
        assert (u_dut.u_acs.last_step_r == WARMUP + u_dut.job_block_r.last_addr);
        if (acs_running) assert (u_dut.u_acs.step_r <= u_dut.u_acs.last_step_r);
        if (u_dut.u_acs.acs_valid_r && u_dut.u_acs.acs_last_r) begin
          assert (u_dut.u_acs.acs_step_r + 1'b1 == u_dut.u_acs.step_r || !acs_running);
        end
        if (surv_written)
          assert (surv_valid_r[u_dut.acs_bank_r] && surv_job_r[u_dut.acs_bank_r] == job_r);
      end
      if (u_dut.sched_r == 2'd2 && watch_surv_r <= u_dut.job_block_r.last_addr) begin
        assert (surv_valid_r[u_dut.acs_bank_r] && surv_job_r[u_dut.acs_bank_r] == job_r);
      end
      if (!u_dut.trace_idle) begin
        assert (u_dut.u_trace.bank_r != u_dut.acs_bank_r);
        assert (u_dut.u_trace.last_addr_r <= LAST_ADDR);
        if (watch_surv_r <= u_dut.u_trace.last_addr_r) begin
          assert (surv_valid_r[u_dut.u_trace.bank_r] && surv_job_r[u_dut.u_trace.bank_r] == trace_job_r);
        end
      end
      if (u_dut.u_trace.reading_r) begin
        assert (!u_dut.trace_idle && u_dut.u_trace.read_addr_r <= u_dut.u_trace.last_addr_r);
        if (u_dut.u_trace.land_r) begin
          assert (u_dut.u_trace.land_addr_r == u_dut.u_trace.read_addr_r + 1'b1);
        end
        if (u_dut.u_trace.word_valid_r) begin
          assert (u_dut.u_trace.word_addr_r == u_dut.u_trace.read_addr_r + 2'd2);
        end
      end
      if (u_dut.u_trace.land_r || u_dut.u_trace.word_valid_r) begin
        assert (u_dut.u_trace.state_r == 2'd2);
      end
      if (u_dut.u_trace.land_r && u_dut.u_trace.word_valid_r) begin
        assert (u_dut.u_trace.word_addr_r == u_dut.u_trace.land_addr_r + 1'b1);
      end

      // nothing of a stream ended by a restart leaves the buffer; the layers task shows that
      // every byte drained was written by its half's job
      if (u_dut.u_out.drain_read) begin
        assert (half_gen_r[drain_half] == gen_r[drain_layer] && !i_restart[drain_layer]);
      end

      // jobs, traceback and halves keep the generation they started with until a restart
      // drops them
      assert (u_dut.last_served_r != 2'd3);
      if (u_dut.sched_r != 2'd0) begin
        assert (job_layer_r != 2'd3 && u_dut.job_select_r == 3'(1 << job_layer_r));
        assert (u_dut.job_block_r.layer == zk_layer_e'(job_layer_r));
        if (u_dut.job_keep_r) assert (job_gen_r == gen_r[job_layer_r]);
      end
      if (u_dut.sched_r == 2'd2) assert (u_dut.job_keep_r);
      if (!u_dut.trace_idle) begin
        assert (trace_layer_r != 2'd3 && trace_gen_r == gen_r[trace_layer_r]);
        assert (u_dut.trace_layer == zk_layer_e'(trace_layer_r));
        assert (u_dut.trace_block_r.layer == zk_layer_e'(trace_layer_r));
      end
      if (u_dut.u_trace.state_r == 2'd2) begin
        assert (u_dut.u_out.half_state_r[u_dut.u_out.fill_half_r] == 2'd1);
      end
      for (int h = 0; h < 2; h++) begin
        if (u_dut.u_out.half_state_r[h] == 2'd2) begin
          assert (u_dut.u_out.half_block_r[h].layer != LAYER_NULL);
          assert (half_gen_r[h] == gen_r[u_dut.u_out.half_block_r[h].layer]);
        end
        if (u_dut.u_out.half_state_r[h] == 2'd1) begin
          assert (u_dut.u_trace.state_r == 2'd2 && u_dut.u_out.fill_half_r == h[0]);
          assert (u_dut.u_out.fill_layer_r == zk_layer_e'(trace_layer_r));
        end
        assert (u_dut.u_out.half_state_r[h] != 2'd3);
      end
`else
      // a launched block ends inside the survivor bank
      if (launch) assert (u_dut.launch_block.last_addr <= VIT_SURV_ADDR_W'(VIT_SURV_WORDS - 1));

      // every llr read by the acs comes from the ring of its job's layer
      if (u_dut.acs_llr_read) assert (u_dut.job_select_r == 3'(1 << job_layer_r));

      // path metrics are read only after this job wrote them
      if (metric_read) assert (metric_fresh_r[metric_bank]);

      // traceback starts from this job's best state and runs on its layer
      if (u_dut.trace_start) assert (best_job_r == job_r);
      if (!u_dut.trace_idle) assert (u_dut.trace_layer == zk_layer_e'(trace_layer_r));

      // a buffered byte leaves with its half's block, the job that wrote it, and that layer
      if (byte_drain) assert (buffer_valid_r);
      if (byte_drain) assert (buffer_job_r == half_job_r[u_dut.u_out.drain_half_r]);
      if (byte_drain) assert (u_dut.u_out.drain_tag.layer == zk_layer_e'(buffer_layer_r));
      if (watch_out_r && byte_valid) assert (byte_tag.layer == zk_layer_e'(out_layer_r));
`endif
    end
  end

endmodule
