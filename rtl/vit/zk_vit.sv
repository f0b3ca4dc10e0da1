module zk_vit
  import zk_pkg::*;
  import zk_vit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,
    input logic i_test_mode,

    input  logic         i_llr_valid,
    output logic         o_llr_ready,
    input  zk_llr_pair_t i_llr_data,
    input  zk_btag_t     i_llr_tag,

    input logic [VIT_LAYERS-1:0] i_restart,
    input logic [VIT_LAYERS-1:0] i_switch,

    output logic           o_byte_valid,
    input  logic           i_byte_ready,
    output logic     [7:0] o_byte_data,
    output zk_btag_t       o_byte_tag,

    output logic o_busy
);

  typedef enum logic [1:0] {
    SCHED_IDLE,
    SCHED_RUN,
    SCHED_HANDOFF
  } sched_state_e;

  logic rst_n;
  assign rst_n = i_rst_n && i_dp_rst_n;

  // rings
  logic [VIT_LAYERS-1:0] layer_select;
  logic [VIT_LAYERS-1:0] ring_full;
  logic [VIT_LAYERS-1:0] ring_reading;
  logic [VIT_LAYERS-1:0] ring_take;
  logic [VIT_LAYERS-1:0] ring_write;
  logic [VIT_LAYERS-1:0] ring_end;
  logic [VIT_LAYERS-1:0] switch_armed_r;
  logic [VIT_LAYERS-1:0] ring_eligible;
  logic [VIT_LAYERS-1:0] ring_first;
  logic [VIT_LAYERS-1:0] ring_launch;
  logic [VIT_LAYERS-1:0] ring_consume;
  logic [VIT_LAYERS-1:0] ring_handover;
  zk_vit_block_t ring_block[VIT_LAYERS];
  zk_llr_pair_t ring_data[VIT_LAYERS];
  logic accept;
  logic [VIT_LAYERS-1:0] stale_r;

  // scheduler and jobs
  sched_state_e sched_r;
  logic [VIT_LAYERS-1:0] pick;
  logic [VIT_LAYER_IDX_W-1:0] pick_index;
  logic [VIT_LAYER_IDX_W-1:0] last_served_r;
  logic [VIT_LAYERS-1:0] job_select_r;
  zk_vit_block_t job_block_r;
  logic job_keep_r;
  logic job_restarted;
  logic launch;
  zk_vit_block_t launch_block;
  logic launch_first;
  logic acs_bank_r;
  zk_vit_state_t best_state_r;
  zk_vit_block_t trace_block_r;

  // acs engine
  logic acs_idle;
  logic acs_llr_read;
  zk_vit_step_t acs_llr_step;
  zk_llr_pair_t acs_llr_data;
  logic acs_surv_write;
  logic [VIT_SURV_ADDR_W-1:0] acs_surv_addr;
  logic [VIT_STATES-1:0] acs_surv_data;
  logic acs_done;
  zk_vit_state_t acs_best_state;

  // traceback
  logic trace_start;
  logic trace_abort;
  logic trace_idle;
  zk_layer_e trace_layer;
  logic trace_surv_read;
  logic trace_surv_bank;
  logic [VIT_SURV_ADDR_W-1:0] trace_surv_addr;
  logic [VIT_STATES-1:0] surv_rdata[2];
  logic half_free;
  logic trace_claim;
  logic trace_byte_write;
  zk_vit_byte_idx_t trace_byte_index;
  logic [7:0] trace_byte_data;
  logic trace_commit;

  // unit clock, while a block is written, launched, decoded, traced or drained
  logic clk;
  logic out_busy;

  zk_idle_cg u_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(rst_n),
      .i_test_mode(i_test_mode),
      .i_activity(i_llr_valid || (|i_restart) || o_busy || launch || !trace_idle || out_busy),
      .o_clk     (clk)
  );

  // input side
  always_comb begin
    for (int l = 0; l < VIT_LAYERS; l++) begin
      layer_select[l] = (i_llr_tag.layer == zk_layer_e'(l));
      ring_reading[l] = acs_llr_read && job_select_r[l];
    end
  end

  assign o_llr_ready = rst_n && !(|(layer_select & (ring_full | ring_reading)));
  assign accept = i_llr_valid && o_llr_ready;
  assign ring_take = accept ? (layer_select & ~i_restart & ~stale_r) : '0;
  assign ring_write = i_llr_tag.valid ? ring_take : '0;

  // A step held at the input across a restart of its layer was issued before the restart, and
  // the stream rules keep it there until it is accepted. It is discarded then, or it would be
  // step 0 of the new stream and shift every byte of the layer by one bit.
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      stale_r <= '0;
    end else if (i_llr_valid) begin
      for (int l = 0; l < VIT_LAYERS; l++) begin
        if (layer_select[l] && i_restart[l] && !accept) begin
          stale_r[l] <= 1'b1;
        end else if (layer_select[l] && accept) begin
          stale_r[l] <= 1'b0;
        end
      end
    end
  end

  // A parameter switch ends the layer's stream in-band: the steps before its next frame start
  // are decoded to the end, and that frame start is step 0 of the new stream. An invalid step
  // with a frame start is zk_demap's marker of a layer that stopped there, and it ends the
  // stream as well.
  assign ring_end = ring_take & switch_armed_r & {VIT_LAYERS{i_llr_tag.frame_start}};

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      switch_armed_r <= '0;
    end else if ((|i_switch) || (|switch_armed_r)) begin
      switch_armed_r <= ((switch_armed_r & ~ring_end) | i_switch) & ~i_restart;
    end
  end

  // each layer's ring runs on its own writes, reads and restarts only, so an
  // unselected layer's ring stays stopped
  for (genvar l = 0; l < VIT_LAYERS; l++) begin : g_layer
    logic ring_clk;

    zk_idle_cg u_ring_gate (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_dp_rst_n(rst_n),
        .i_test_mode(i_test_mode),
        .i_activity(i_restart[l] || ring_write[l] || ring_end[l] || ring_consume[l]
            || ring_launch[l] || ring_reading[l] || ring_handover[l]),
        .o_clk     (ring_clk)
    );

    zk_vit_ring u_ring (
        .i_clk              (ring_clk),
        .i_rst_n            (rst_n),
        .i_test_mode        (i_test_mode),
        .i_restart          (i_restart[l]),
        .i_write            (ring_write[l]),
        .i_end              (ring_end[l]),
        .i_write_data       (i_llr_data),
        .i_write_frame_start(i_llr_tag.frame_start),
        .i_write_epoch      (i_llr_tag.epoch),
        .i_write_frame      (i_llr_tag.frame),
        .o_full             (ring_full[l]),
        .o_eligible         (ring_eligible[l]),
        .o_first            (ring_first[l]),
        .i_launch           (ring_launch[l]),
        .o_launch_block     (ring_block[l]),
        .i_consume          (ring_consume[l]),
        .o_handover         (ring_handover[l]),
        .i_read             (ring_reading[l]),
        .i_read_step        (acs_llr_step),
        .o_read_data        (ring_data[l])
    );
  end

  // round robin from the layer after the last one served
  always_comb begin
    logic found;
    logic [VIT_LAYER_IDX_W:0] candidate;
    logic [VIT_LAYER_IDX_W:0] layers;
    layers = (VIT_LAYER_IDX_W + 1)'(unsigned'(VIT_LAYERS));
    pick = '0;
    pick_index = '0;
    found = 1'b0;
    for (int offset = 1; offset <= VIT_LAYERS; offset++) begin
      candidate = (VIT_LAYER_IDX_W + 1)'(last_served_r) + (VIT_LAYER_IDX_W + 1)'(unsigned'(offset));
      if (candidate >= layers) begin
        candidate = candidate - layers;
      end
      if (!found && ring_eligible[candidate[VIT_LAYER_IDX_W-1:0]]) begin
        found = 1'b1;
        pick[candidate[VIT_LAYER_IDX_W-1:0]] = 1'b1;
        pick_index = candidate[VIT_LAYER_IDX_W-1:0];
      end
    end
  end

  always_comb begin
    launch_block = '0;
    launch_first = 1'b0;
    for (int l = 0; l < VIT_LAYERS; l++) begin
      if (pick[l]) begin
        launch_block = ring_block[l];
        launch_block.layer = zk_layer_e'(l);
        launch_first = ring_first[l];
      end
    end
  end

  assign launch = (sched_r == SCHED_IDLE) && (|ring_eligible);
  assign ring_launch = launch ? pick : '0;
  assign job_restarted = |(i_restart & job_select_r);
  assign ring_consume = (acs_done && job_keep_r) ? (job_select_r & ~i_restart) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sched_r <= SCHED_IDLE;
    end else begin
      case (sched_r)
        SCHED_IDLE: if (launch) sched_r <= SCHED_RUN;
        SCHED_RUN:
        if (acs_done) begin
          sched_r <= (job_keep_r && !job_restarted) ? SCHED_HANDOFF : SCHED_IDLE;
        end
        SCHED_HANDOFF: if (job_restarted || trace_start) sched_r <= SCHED_IDLE;
        default: sched_r <= SCHED_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_served_r <= '0;
      job_select_r  <= '0;
      job_keep_r    <= 1'b0;
      acs_bank_r    <= 1'b0;
    end else begin
      if (launch) begin
        last_served_r <= pick_index;
        job_select_r  <= pick;
        job_keep_r    <= !(|(pick & i_restart));
      end else if (job_restarted) begin
        job_keep_r <= 1'b0;
      end
      if (trace_start) begin
        acs_bank_r <= !acs_bank_r;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      job_block_r <= launch_block;
    end
    if (acs_done) begin
      best_state_r <= acs_best_state;
    end
    if (trace_start) begin
      trace_block_r <= job_block_r;
    end
  end

  assign o_busy = (sched_r != SCHED_IDLE);

  // acs engine
  always_comb begin
    acs_llr_data = '0;
    for (int l = 0; l < VIT_LAYERS; l++) begin
      if (job_select_r[l]) begin
        acs_llr_data = ring_data[l];
      end
    end
  end

  zk_vit_acs u_acs (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_start     (launch),
      .i_first     (launch_first),
      .i_last_addr (launch_block.last_addr),
      .o_idle      (acs_idle),
      .o_llr_read  (acs_llr_read),
      .o_llr_step  (acs_llr_step),
      .i_llr_data  (acs_llr_data),
      .o_surv_write(acs_surv_write),
      .o_surv_addr (acs_surv_addr),
      .o_surv_data (acs_surv_data),
      .o_done      (acs_done),
      .o_best_state(acs_best_state)
  );

  // survivor banks, the acs writes one while traceback reads the other
  for (genvar b = 0; b < 2; b++) begin : g_surv
    logic acs_access;
    logic trace_access;
    assign acs_access   = acs_surv_write && (acs_bank_r == b[0]);
    assign trace_access = trace_surv_read && (trace_surv_bank == b[0]);

    zk_spram #(
        .DEPTH(VIT_SURV_WORDS),
        .WIDTH(VIT_STATES)
    ) u_surv (
        .i_clk  (clk),
        .i_test_mode(i_test_mode),
        .i_ce   (rst_n && (acs_access || trace_access)),
        .i_we   (acs_access),
        .i_addr (acs_access ? acs_surv_addr : trace_surv_addr),
        .i_wdata(acs_surv_data),
        .o_rdata(surv_rdata[b]),
        .i_sleep(1'b0)
    );

`ifndef SYNTHESIS
    a_bank_owner :
    assert property (@(posedge i_clk) disable iff (!rst_n) !(acs_access && trace_access));
`endif
  end

  // traceback
  assign trace_start = (sched_r == SCHED_HANDOFF) && !job_restarted && trace_idle;

  always_comb begin
    trace_abort = 1'b0;
    for (int l = 0; l < VIT_LAYERS; l++) begin
      if (i_restart[l] && trace_layer == zk_layer_e'(l) && !trace_idle) begin
        trace_abort = 1'b1;
      end
    end
  end

  zk_vit_trace u_trace (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_start          (trace_start),
      .i_start_bank     (acs_bank_r),
      .i_start_state    (best_state_r),
      .i_start_layer    (job_block_r.layer),
      .i_start_last_addr(job_block_r.last_addr),
      .i_start_last_byte(job_block_r.last_byte),
      .i_abort          (trace_abort),
      .o_idle           (trace_idle),
      .o_layer          (trace_layer),
      .o_surv_read      (trace_surv_read),
      .o_surv_bank      (trace_surv_bank),
      .o_surv_addr      (trace_surv_addr),
      .i_surv_data      (surv_rdata[trace_surv_bank]),
      .i_half_free      (half_free),
      .o_claim          (trace_claim),
      .o_byte_write     (trace_byte_write),
      .o_byte_index     (trace_byte_index),
      .o_byte_data      (trace_byte_data),
      .o_commit         (trace_commit)
  );

  zk_vit_out u_out (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_test_mode   (i_test_mode),
      .i_restart     (i_restart),
      .o_half_free   (half_free),
      .i_claim       (trace_claim),
      .i_claim_layer (trace_layer),
      .i_byte_write  (trace_byte_write),
      .i_byte_index  (trace_byte_index),
      .i_byte_data   (trace_byte_data),
      .i_commit      (trace_commit),
      .i_commit_block(trace_block_r),
      .o_byte_valid  (o_byte_valid),
      .i_byte_ready  (i_byte_ready),
      .o_byte_data   (o_byte_data),
      .o_byte_tag    (o_byte_tag),
      .o_busy        (out_busy)
  );

`ifndef SYNTHESIS
  // an eligible layer sees at most two blocks of other layers launched first
  logic [1:0] wait_blocks_r[VIT_LAYERS];
  for (genvar l = 0; l < VIT_LAYERS; l++) begin : g_wait
    logic waiting;
    assign waiting = ring_eligible[l] && !((sched_r != SCHED_IDLE) && job_select_r[l]);
    always_ff @(posedge clk) begin
      if (!rst_n || !waiting || ring_launch[l]) begin
        wait_blocks_r[l] <= '0;
      end else if (launch && wait_blocks_r[l] != 2'd3) begin
        wait_blocks_r[l] <= wait_blocks_r[l] + 1'b1;
      end
    end
    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!rst_n) wait_blocks_r[l] <= 2'd2);
  end

  a_layer_in_range :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      (i_llr_valid && i_llr_tag.valid) |-> (|layer_select));
  a_no_llr_minus_eight :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      (i_llr_valid && i_llr_tag.valid) |-> (i_llr_data.g1 != 4'sh8 && i_llr_data.g2 != 4'sh8));
  a_stale_step_held :
  assert property (@(posedge i_clk) disable iff (!rst_n) (stale_r != '0) |-> i_llr_valid);
  a_input_hold :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      (i_llr_valid && !o_llr_ready) |=> (i_llr_valid && $stable(
      i_llr_data
  ) && $stable(
      i_llr_tag
  )));
  a_launch_acs_idle :
  assert property (@(posedge i_clk) disable iff (!rst_n) launch |-> acs_idle);
  a_one_job_layer :
  assert property (@(posedge i_clk) disable iff (!rst_n) $onehot0(job_select_r));

  // layer contexts: the job that runs a block reads its layer's ring, and its traceback reads
  // only the survivor words the same job wrote
  logic [3:0] jobs_r;
  logic [3:0] job_number_r;
  logic [3:0] best_job_r;
  logic [3:0] trace_job_r;
  logic [3:0] surv_job_r[2][VIT_SURV_WORDS];
  logic [2:0] generation_r[VIT_LAYERS];
  logic [2:0] job_generation_r;
  logic [2:0] trace_generation_r;
  logic [VIT_LAYER_IDX_W-1:0] trace_index;

  logic [VIT_LAYERS-1:0] job_mask;

  assign trace_index = VIT_LAYER_IDX_W'(trace_block_r.layer);

  always_comb begin
    for (int l = 0; l < VIT_LAYERS; l++) job_mask[l] = (job_block_r.layer == zk_layer_e'(l));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_r <= '0;
      for (int l = 0; l < VIT_LAYERS; l++) generation_r[l] <= '0;
    end else begin
      for (int l = 0; l < VIT_LAYERS; l++) begin
        if (i_restart[l]) generation_r[l] <= generation_r[l] + 1'b1;
      end
      if (launch) begin
        jobs_r <= jobs_r + 1'b1;
        job_number_r <= jobs_r;
        job_generation_r <= generation_r[pick_index];
      end
      if (acs_done) best_job_r <= job_number_r;
      if (trace_start) begin
        trace_job_r <= job_number_r;
        trace_generation_r <= job_generation_r;
      end
      if (acs_surv_write) surv_job_r[acs_bank_r][acs_surv_addr] <= job_number_r;
    end
  end

  a_llr_own_layer :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      acs_llr_read |-> (job_select_r == job_mask));
  a_best_own_job :
  assert property (@(posedge i_clk) disable iff (!rst_n) trace_start |-> (best_job_r == job_number_r));
  a_trace_own_layer :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !trace_idle |-> (trace_layer == trace_block_r.layer));
  a_surv_own_job :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      trace_surv_read |-> (surv_job_r[trace_surv_bank][trace_surv_addr] == trace_job_r));
  a_commit_same_stream :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      trace_commit |-> (trace_generation_r == generation_r[trace_index]
      && !i_restart[trace_index]));
`endif

endmodule
