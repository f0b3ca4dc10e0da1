module zk_rs_deint
  import zk_pkg::*;
  import zk_rs_pkg::*;
#(
    parameter  int LAYERS  = zk_build_pkg::LAYERS,
    localparam int LAYER_W = (LAYERS > 1) ? $clog2(LAYERS) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_test_mode,
    // byte stream from zk_vit
    input  logic                  i_byte_valid,
    output logic                  o_byte_ready,
    input  logic     [       7:0] i_byte_data,
    input  zk_btag_t              i_byte_tag,
    input  logic     [LAYERS-1:0] i_restart,
    input  logic     [LAYERS-1:0] i_switch,
    // admission from the ring and the syndrome slots
    input  logic     [LAYERS-1:0] i_ring_room,
    input  logic     [LAYERS-1:0] i_slot_busy,
    output logic     [LAYERS-1:0] o_reserve,
    // deinterleaved bytes
    output logic                  o_valid,
    output rs_byte_t              o_byte,
    // restart reaching the end of the byte pipeline
    output logic     [LAYERS-1:0] o_abandon,
    output logic     [LAYERS-1:0] o_active,
    output logic     [LAYERS-1:0] o_locked,
    output logic                  o_busy
);

  localparam int MISS_W = $clog2(LOCK_OUT + 1);
  localparam int GOOD_W = $clog2(LOCK_IN + 1);
  localparam int FILL_W = $clog2(FILL_PACKETS + 1);
  localparam int ABANDON_DELAY = 3;

  typedef logic [DEINT_PTR_W-1:0] branch_ptrs_t[BRANCHES-1];

  // per-layer lock, position and frame state
  lock_state_e                     lock_r             [       LAYERS];
  logic         [       POS_W-1:0] pos_r              [       LAYERS];
  logic         [    BRANCH_W-1:0] branch_r           [       LAYERS];
  logic         [      GOOD_W-1:0] good_r             [       LAYERS];
  logic         [      MISS_W-1:0] miss_r             [       LAYERS];
  logic         [      FILL_W-1:0] fill_r             [       LAYERS];
  zk_epoch_t                       epoch_r            [       LAYERS];
  zk_frame_t                       frame_r            [       LAYERS];
  logic                            running_r          [       LAYERS];
  logic                            noted_r            [       LAYERS];
  zk_skip_t                        index_r            [       LAYERS];
  logic                            cw_run_r           [       LAYERS];
  logic                            cw_advance_r       [       LAYERS];
  logic                            cw_seed_r          [       LAYERS];
  logic                            cw_frame_first_r   [       LAYERS];
  branch_ptrs_t                    ptr_r              [       LAYERS];

  logic         [      LAYERS-1:0] restart_r;
  logic         [      LAYERS-1:0] flush_r;
  logic         [      LAYERS-1:0] switch_armed_r;
  logic                            switch_hit;
  logic         [      LAYERS-1:0] switch_restart;
  logic         [      LAYERS-1:0] abandon_pipe_r     [ABANDON_DELAY];

  // input register
  logic                            in_valid_r;
  logic         [             7:0] in_data_r;
  zk_btag_t                        in_tag_r;
  logic                            consume;
  logic                            accept;

  // ram phase register
  logic                            a_valid_r;
  rs_byte_t                        a_byte_r;
  logic                            a_bypass_r;
  logic         [DEINT_ADDR_W-1:0] a_addr_r;

  logic                            b_valid_r;
  rs_byte_t                        b_byte_r;

  // decoded view of the byte in the input register
  logic         [     LAYER_W-1:0] layer;
  logic                            layer_ok;
  lock_state_e                     lock_now;
  logic         [       POS_W-1:0] pos_now;
  logic         [    BRANCH_W-1:0] branch_now;
  logic                            candidate;
  logic         [       POS_W-1:0] pos_nxt;
  logic         [    BRANCH_W-1:0] branch_nxt;
  logic                            enters;
  logic                            sync_exact;
  logic                            sync_near;
  logic                            at_sync;

  lock_state_e                     lock_nxt;
  logic         [      GOOD_W-1:0] good_nxt;
  logic         [      MISS_W-1:0] miss_nxt;
  logic         [      FILL_W-1:0] fill_nxt;
  zk_epoch_t                       epoch_nxt;
  zk_frame_t                       frame_nxt;
  logic                            running_nxt;
  logic                            noted_nxt;
  zk_skip_t                        index_nxt;
  logic                            cw_run_nxt;
  logic                            cw_advance_nxt;
  logic                            cw_seed_nxt;
  logic                            cw_frame_first_nxt;
  logic                            frame_first;
  logic                            frame_tag;

  logic                            byte_run;
  logic                            byte_advance;
  logic                            byte_store;
  logic                            byte_last;
  logic                            admit;
  logic                            issue;
  logic                            bypass;
  logic         [DEINT_ADDR_W-1:0] issue_addr;
  logic         [ DEINT_PTR_W-1:0] ptr_now;
  rs_byte_t                        issue_byte;

  logic         [             7:0] ram_rdata          [       LAYERS];

  // bytes of a layer the build lacks, or with valid low, are dropped
  assign layer_ok = (int'(in_tag_r.layer) < LAYERS) && in_tag_r.valid;
  assign layer = layer_ok ? in_tag_r.layer[LAYER_W-1:0] : '0;

  always_comb begin
    lock_now   = lock_r[layer];
    pos_now    = pos_r[layer];
    branch_now = branch_r[layer];
    ptr_now    = '0;
    for (int branch = 0; branch < BRANCHES - 1; branch++) begin
      if (branch_now == BRANCH_W'(unsigned'(branch))) ptr_now = ptr_r[layer][branch];
    end
  end

  // sync byte checks
  assign sync_exact = in_data_r == SYNC_BYTE;
  assign sync_near = bit_distance(in_data_r, SYNC_BYTE) <= 8'(unsigned'(SYNC_TOLERANCE));
  // a multiplex frame holds whole packets, so a frame-start byte is a sync position whatever its
  // value, which may be an erasure fill at the start of a stream
  assign candidate = (lock_now == LOCK_HUNT) && (sync_exact || frame_tag);
  assign at_sync = candidate || ((lock_now != LOCK_HUNT) && (pos_now == '0));

  // lock state
  always_comb begin
    lock_nxt = lock_now;
    good_nxt = good_r[layer];
    miss_nxt = miss_r[layer];
    unique case (lock_now)
      LOCK_HUNT: begin
        // the next sync bytes of a start can be damaged too, so a frame-start byte is held at once
        if (candidate && frame_tag) begin
          lock_nxt = LOCK_HELD;
          miss_nxt = '0;
        end else if (candidate) begin
          lock_nxt = LOCK_VERIFY;
          good_nxt = GOOD_W'(unsigned'(1));
        end
      end
      LOCK_VERIFY: begin
        if (pos_now == '0) begin
          if (!sync_exact) begin
            lock_nxt = LOCK_HUNT;
          end else if (good_r[layer] == GOOD_W'(unsigned'(LOCK_IN - 1))) begin
            lock_nxt = LOCK_HELD;
            miss_nxt = '0;
          end else begin
            good_nxt = good_r[layer] + GOOD_W'(unsigned'(1));
          end
        end
      end
      LOCK_HELD: begin
        if (pos_now == '0) begin
          if (sync_near) begin
            miss_nxt = '0;
          end else if (miss_r[layer] == MISS_W'(unsigned'(LOCK_OUT - 1))) begin
            lock_nxt = LOCK_HUNT;
          end else begin
            miss_nxt = miss_r[layer] + MISS_W'(unsigned'(1));
          end
        end
      end
    endcase
  end

  assign enters = lock_nxt != LOCK_HUNT;

  // delay line fill and codeword start
  assign frame_tag = in_tag_r.frame_start;

  always_comb begin
    fill_nxt           = fill_r[layer];
    epoch_nxt          = epoch_r[layer];
    frame_nxt          = frame_r[layer];
    running_nxt        = running_r[layer];
    noted_nxt          = noted_r[layer];
    index_nxt          = index_r[layer];
    cw_run_nxt         = cw_run_r[layer];
    cw_advance_nxt     = cw_advance_r[layer];
    cw_seed_nxt        = cw_seed_r[layer];
    cw_frame_first_nxt = cw_frame_first_r[layer];
    frame_first        = 1'b0;
    if (!enters) begin
      running_nxt = 1'b0;
      noted_nxt = 1'b0;
      cw_run_nxt = 1'b0;
      cw_advance_nxt = 1'b0;
      cw_seed_nxt = 1'b0;
      cw_frame_first_nxt = 1'b0;
    end else if (at_sync) begin
      if (candidate) begin
        fill_nxt = '0;
      end else if (fill_r[layer] != FILL_W'(unsigned'(FILL_PACKETS))) begin
        fill_nxt = fill_r[layer] + FILL_W'(unsigned'(1));
      end

      // a frame start before the delay line is full is noted and its codewords are counted
      if (frame_tag) begin
        noted_nxt = 1'b1;
        index_nxt = '0;
      end else if (noted_r[layer]) begin
        index_nxt = index_r[layer] + 1'b1;
      end

      // every branch holds bytes written since the lock began once the line is full
      frame_first = noted_nxt && (fill_nxt == FILL_W'(unsigned'(FILL_PACKETS))) &&
          (frame_tag || !running_r[layer]);
      if (frame_tag) begin
        epoch_nxt = in_tag_r.epoch;
        frame_nxt = in_tag_r.frame;
      end
      if (frame_first) begin
        running_nxt = 1'b1;
      end
      cw_run_nxt = running_nxt;
      cw_advance_nxt = !running_nxt && noted_nxt;
      cw_seed_nxt = frame_tag;
      cw_frame_first_nxt = frame_first;
    end
  end

  // byte flags
  assign byte_run = enters && cw_run_nxt;
  assign byte_advance = enters && cw_advance_nxt;
  assign byte_store = byte_run && !at_sync && (pos_now <= POS_W'(unsigned'(STORED_LAST)));
  assign byte_last = byte_run && !at_sync && (pos_now == POS_W'(unsigned'(RS_N - 1)));

  always_comb begin
    issue_byte = '0;
    issue_byte.layer = in_tag_r.layer;
    issue_byte.run = byte_run;
    issue_byte.advance = byte_advance;
    issue_byte.first = at_sync;
    issue_byte.last = byte_last;
    issue_byte.store = byte_store;
    issue_byte.prbs_reset = (byte_run || byte_advance) && cw_seed_r[layer] &&
        (pos_now == POS_W'(unsigned'(1)));
    issue_byte.meta.frame_first = frame_first;
    issue_byte.meta.frame = frame_nxt;
    issue_byte.meta.skip = frame_first ? index_nxt : '0;
    issue_byte.meta.epoch = epoch_nxt;
    issue_byte.data = in_data_r;
  end

  // next position, the sync byte is position 0 on branch 11
  always_comb begin
    if (at_sync) begin
      pos_nxt = POS_W'(unsigned'(1));
    end else if (pos_now == POS_W'(unsigned'(RS_N - 1))) begin
      pos_nxt = '0;
    end else begin
      pos_nxt = pos_now + POS_W'(unsigned'(1));
    end
    if (at_sync || (branch_now == BRANCH_W'(unsigned'(BRANCHES - 1)))) begin
      branch_nxt = '0;
    end else begin
      branch_nxt = branch_now + BRANCH_W'(unsigned'(1));
    end
  end

  // branch 11 carries the sync byte and has no delay
  assign bypass = at_sync || (branch_now == BRANCH_W'(unsigned'(BRANCHES - 1)));

  always_comb begin
    issue_addr = '0;
    for (int branch = 0; branch < BRANCHES - 1; branch++) begin
      if (branch_now == BRANCH_W'(unsigned'(branch))) begin
        issue_addr = DEINT_ADDR_W'(branch_base(branch)) + DEINT_ADDR_W'(ptr_now);
      end
    end
  end

  // admission
  always_comb begin
    admit = 1'b1;
    if (byte_store && !i_ring_room[layer]) admit = 1'b0;
    if (byte_last && i_slot_busy[layer]) admit = 1'b0;
  end

  // A switch ends the layer's stream at its next frame-start byte, which is held while the
  // layer restarts and is then the first byte of the new stream.
  assign switch_hit = in_valid_r && layer_ok && in_tag_r.frame_start && switch_armed_r[layer] &&
      !restart_r[layer];

  always_comb begin
    switch_restart = '0;
    if (switch_hit) switch_restart[layer] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      switch_armed_r <= '0;
    end else if ((|i_switch) || (|switch_armed_r)) begin
      switch_armed_r <= ((switch_armed_r & ~switch_restart) | i_switch) & ~i_restart;
    end
  end

  assign issue = in_valid_r && layer_ok && enters && !a_valid_r && !restart_r[layer] && admit &&
      !switch_hit;
  assign consume = in_valid_r && !switch_hit &&
      (!layer_ok || flush_r[layer] || (!restart_r[layer] && !enters) || issue);
  assign o_byte_ready = !in_valid_r || consume;
  assign accept = i_byte_valid && o_byte_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else if (accept || consume) begin
      in_valid_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      in_data_r <= i_byte_data;
      in_tag_r  <= i_byte_tag;
    end
  end

  // layer state update
  for (genvar layer_index = 0; layer_index < LAYERS; layer_index++) begin : g_layer
    logic step;
    logic restart;
    logic layer_clk;
    lock_state_e layer_lock_r;
    logic [POS_W-1:0] layer_pos_r;
    logic [BRANCH_W-1:0] layer_branch_r;
    logic [GOOD_W-1:0] layer_good_r;
    logic [MISS_W-1:0] layer_miss_r;
    logic [FILL_W-1:0] layer_fill_r;
    zk_epoch_t layer_epoch_r;
    zk_frame_t layer_frame_r;
    logic layer_running_r;
    logic layer_noted_r;
    zk_skip_t layer_index_r;
    logic layer_cw_run_r;
    logic layer_cw_advance_r;
    logic layer_cw_seed_r;
    logic layer_cw_frame_first_r;
    branch_ptrs_t layer_ptr_r;
    assign step = consume && layer_ok && !restart_r[layer_index] && (layer == LAYER_W'(unsigned'(layer_index)));
    assign restart = restart_r[layer_index];

    // each layer's lock, frame and pointer state runs only on a byte or restart of its own
    zk_idle_cg u_layer_gate (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_dp_rst_n (i_rst_n),
        .i_test_mode(i_test_mode),
        .i_activity (restart || (in_valid_r && layer_ok && (layer == LAYER_W'(unsigned'(layer_index))))),
        .o_clk      (layer_clk)
    );

    always_ff @(posedge layer_clk) begin
      if (!i_rst_n) begin
        layer_lock_r           <= LOCK_HUNT;
        layer_pos_r            <= '0;
        layer_branch_r         <= '0;
        layer_good_r           <= '0;
        layer_miss_r           <= '0;
        layer_fill_r           <= '0;
        layer_epoch_r          <= '0;
        layer_frame_r          <= '0;
        layer_running_r        <= 1'b0;
        layer_noted_r          <= 1'b0;
        layer_index_r          <= '0;
        layer_cw_run_r         <= 1'b0;
        layer_cw_advance_r     <= 1'b0;
        layer_cw_seed_r        <= 1'b0;
        layer_cw_frame_first_r <= 1'b0;
      end else if (restart) begin
        layer_lock_r           <= LOCK_HUNT;
        layer_running_r        <= 1'b0;
        layer_noted_r          <= 1'b0;
        layer_cw_run_r         <= 1'b0;
        layer_cw_advance_r     <= 1'b0;
        layer_cw_seed_r        <= 1'b0;
        layer_cw_frame_first_r <= 1'b0;
      end else if (step) begin
        layer_lock_r           <= lock_nxt;
        layer_good_r           <= good_nxt;
        layer_miss_r           <= miss_nxt;
        layer_fill_r           <= fill_nxt;
        layer_epoch_r          <= epoch_nxt;
        layer_frame_r          <= frame_nxt;
        layer_running_r        <= running_nxt;
        layer_noted_r          <= noted_nxt;
        layer_index_r          <= index_nxt;
        layer_cw_run_r         <= cw_run_nxt;
        layer_cw_advance_r     <= cw_advance_nxt;
        layer_cw_seed_r        <= cw_seed_nxt;
        layer_cw_frame_first_r <= cw_frame_first_nxt;
        if (enters) begin
          layer_pos_r    <= pos_nxt;
          layer_branch_r <= branch_nxt;
        end
      end
    end

    assign lock_r[layer_index] = layer_lock_r;
    assign pos_r[layer_index] = layer_pos_r;
    assign branch_r[layer_index] = layer_branch_r;
    assign good_r[layer_index] = layer_good_r;
    assign miss_r[layer_index] = layer_miss_r;
    assign fill_r[layer_index] = layer_fill_r;
    assign epoch_r[layer_index] = layer_epoch_r;
    assign frame_r[layer_index] = layer_frame_r;
    assign running_r[layer_index] = layer_running_r;
    assign noted_r[layer_index] = layer_noted_r;
    assign index_r[layer_index] = layer_index_r;
    assign cw_run_r[layer_index] = layer_cw_run_r;
    assign cw_advance_r[layer_index] = layer_cw_advance_r;
    assign cw_seed_r[layer_index] = layer_cw_seed_r;
    assign cw_frame_first_r[layer_index] = layer_cw_frame_first_r;
    assign ptr_r[layer_index] = layer_ptr_r;

    // branch pointers
    for (genvar branch = 0; branch < BRANCHES - 1; branch++) begin : g_branch
      always_ff @(posedge layer_clk) begin
        if (!i_rst_n) begin
          layer_ptr_r[branch] <= '0;
        end else if (issue && (layer == LAYER_W'(unsigned'(layer_index))) && !bypass &&
                     (branch_now == BRANCH_W'(unsigned'(branch)))) begin
          layer_ptr_r[branch] <= (ptr_now == DEINT_PTR_W'(branch_length(branch) - 1)) ? '0 :
              ptr_now + DEINT_PTR_W'(unsigned'(1));
        end
      end
    end

    // delay line ram, asleep while hunting because its contents are not needed
    logic ram_sleep;
    logic ram_read;
    logic ram_write;
    logic ram_ce;
    assign ram_sleep = lock_r[layer_index] == LOCK_HUNT;
    assign ram_read = issue && (layer == LAYER_W'(unsigned'(layer_index))) && !bypass;
    assign ram_write = a_valid_r && !a_bypass_r && (a_byte_r.layer == 2'(unsigned'(layer_index)));
    // no access before the first reset has settled the control state
    assign ram_ce = (ram_read || ram_write) && !ram_sleep && i_rst_n;

    zk_spram #(
        .DEPTH(DEINT_DEPTH),
        .WIDTH(8)
    ) u_delay_ram (
        .i_clk  (i_clk),
        .i_test_mode(i_test_mode),
        .i_ce   (ram_ce),
        .i_we   (ram_write),
        .i_addr (ram_write ? a_addr_r : issue_addr),
        .i_wdata(a_byte_r.data),
        .o_rdata(ram_rdata[layer_index]),
        .i_sleep(ram_sleep)
    );

    assign o_reserve[layer_index] = issue && byte_store && (layer == LAYER_W'(unsigned'(layer_index)));
    assign o_active[layer_index] = lock_r[layer_index] != LOCK_HUNT;
    assign o_locked[layer_index] = lock_r[layer_index] == LOCK_HELD;
    assign o_abandon[layer_index] = abandon_pipe_r[ABANDON_DELAY-1][layer_index];
  end

  // restart is applied one cycle late, and reaches the ring after the bytes issued before it
  logic restart_pending;
  always_comb begin
    restart_pending = |restart_r;
    for (int stage = 0; stage < ABANDON_DELAY; stage++) begin
      restart_pending = restart_pending || (|abandon_pipe_r[stage]);
    end
  end

  // A byte of the layer still in the input register when a restart is applied was sent
  // before it, so it is dropped. Taken as the first byte of the new stream, a 0x47 there
  // would start a lock off the packet grid. The frame-start byte of a switch is kept.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_r <= '0;
      flush_r <= '0;
      for (int stage = 0; stage < ABANDON_DELAY; stage++) abandon_pipe_r[stage] <= '0;
    end else if ((|i_restart) || switch_hit || restart_pending) begin
      restart_r <= i_restart | switch_restart;
      flush_r <= i_restart;
      abandon_pipe_r[0] <= restart_r;
      for (int stage = 1; stage < ABANDON_DELAY; stage++) begin
        abandon_pipe_r[stage] <= abandon_pipe_r[stage-1];
      end
    end
  end

  // ram phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else if (issue || a_valid_r) begin
      a_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      a_byte_r   <= issue_byte;
      a_bypass_r <= bypass;
      a_addr_r   <= issue_addr;
    end
  end

  // delayed byte out of the ram
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else if (a_valid_r || b_valid_r) begin
      b_valid_r <= a_valid_r && (a_byte_r.run || a_byte_r.advance);
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_valid_r && (a_byte_r.run || a_byte_r.advance)) begin
      b_byte_r <= a_byte_r;
      if (!a_bypass_r) b_byte_r.data <= ram_rdata[a_byte_r.layer[LAYER_W-1:0]];
    end
  end

  assign o_valid = b_valid_r;
  assign o_byte  = b_byte_r;
  assign o_busy  = in_valid_r || a_valid_r || b_valid_r || restart_pending;

`ifndef SYNTHESIS
  // zk_vit withdraws a byte of a layer that restarts
  logic offered_restart;
  always_comb begin
    offered_restart = 1'b0;
    for (int l = 0; l < LAYERS; l++) begin
      if (i_restart[l] && int'(i_byte_tag.layer) == l) offered_restart = 1'b1;
    end
  end

  a_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_byte_valid && !o_byte_ready && !offered_restart |=> i_byte_valid && $stable(
      i_byte_data
  ) && $stable(
      i_byte_tag
  ));
  a_issue_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_valid_r |-> !issue);
  a_skip_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && frame_first |-> index_nxt <= SKIP_W'(unsigned'(FILL_PACKETS)));
  a_position_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_valid_r && layer_ok |-> pos_now < POS_W'(unsigned'(RS_N)) && branch_now < BRANCH_W'(unsigned'(BRANCHES)));
  a_sync_on_branch_11 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_valid_r && layer_ok && (lock_now != LOCK_HUNT) && (pos_now == '0)
      |-> branch_now == BRANCH_W'(unsigned'(BRANCHES - 1)));
  for (genvar layer_index = 0; layer_index < LAYERS; layer_index++) begin : g_ptr_check
    for (genvar branch = 0; branch < BRANCHES - 1; branch++) begin : g_branch_check
      a_ptr_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          ptr_r[layer_index][branch] < DEINT_PTR_W'(branch_length(
          branch
      )));
    end
  end
`endif

endmodule
