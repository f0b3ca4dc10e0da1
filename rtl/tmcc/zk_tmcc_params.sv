module zk_tmcc_params
  import zk_build_pkg::*;
  import zk_pkg::*;
  import zk_regs_pkg::*;
  import zk_tmcc_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_dp_rst_n,
    input  logic                             i_test_mode,
    input  logic                             i_frame_valid,
    input  logic                             i_frame_tracked,
    input  logic                             i_parse,
    input  logic                             i_boundary,
    // parity and sync bits are not parsed
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            [ TMCC_BITS-1:0] i_bits,
    input  zk_force_t                        i_force,
    /* verilator lint_on UNUSEDSIGNAL */
    input  zk_tmcc_erased_t                  i_erased,
    input  logic                             i_commit,
    output zk_epoch_t                        o_epoch,
    output zk_param_set_t                    o_param_sets    [2],
    output logic            [           1:0] o_switch_source,
    output logic            [LAYERS_MAX-1:0] o_layer_restart,
    output logic            [LAYERS_MAX-1:0] o_layer_switch,
    output logic                             o_param_switch,
    output logic                             o_param_mismatch,
    output logic                             o_cfg_tmcc_code,
    output zk_tmcc_info_t                    o_info,
    input  zk_tbus_req_t                     i_tbus_req,
    output zk_tbus_rsp_t                     o_tbus_rsp,
    output logic                             o_busy
);

  localparam logic [4:0] STEP_LAST = 5'(PARSE_STEPS - 1);
  localparam logic [3:0] COUNT_IDLE = 4'd15;

  typedef logic [LAYERS_MAX-1:0] marks_t;

  logic rst_n;
  assign rst_n = i_rst_n && i_dp_rst_n;

  // field codes in parse order: set, layer, field
  logic [3:0] codes[PARSE_STEPS];
  logic [LAYER_BITS-1:0] layer_bits[2][LAYERS_MAX];

  for (genvar set = 0; set < 2; set++) begin : g_set
    for (genvar layer = 0; layer < LAYERS_MAX; layer++) begin : g_layer
      localparam int BASE = (set == 0 ? B_CURRENT : B_NEXT) + 1 + LAYER_BITS * layer;
      assign layer_bits[set][layer] = i_bits[BASE+:LAYER_BITS];
      for (genvar field = 0; field < CODE_FIELDS; field++) begin : g_field
        localparam int FIRST = (set == 0 ? B_CURRENT : B_NEXT) + field_offset(layer, field);
        localparam int WIDTH = field_width(field);
        logic [3:0] code;
        // B first is the most significant bit of the code
        always_comb begin
          code = '0;
          for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
            code[WIDTH-1-bit_index] = i_bits[FIRST+bit_index];
          end
        end
        assign codes[(set*LAYERS_MAX+layer)*CODE_FIELDS+field] = code;
      end
    end
  end

  // parser
  logic                    parse_busy_r;
  logic [             4:0] step_r;
  logic                    data_valid_r;
  logic [             4:0] data_step_r;
  logic                    build_r;
  logic                    decide_r;
  logic [CODE_ENTRY_W-1:0] entries_r    [PARSE_STEPS];
  logic                    parse_read;
  logic [ CODE_ADDR_W-1:0] parse_addr;

  assign parse_read = parse_busy_r;
  assign parse_addr = {step_r[1:0], codes[step_r]};

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      parse_busy_r <= 1'b0;
      step_r       <= '0;
      data_valid_r <= 1'b0;
      data_step_r  <= '0;
      build_r      <= 1'b0;
      decide_r     <= 1'b0;
    end else begin
      data_valid_r <= parse_busy_r;
      data_step_r  <= step_r;
      build_r      <= data_valid_r && (data_step_r == STEP_LAST);
      decide_r     <= build_r;
      if (i_parse) begin
        parse_busy_r <= 1'b1;
        step_r       <= '0;
      end else if (parse_busy_r) begin
        parse_busy_r <= (step_r != STEP_LAST);
        step_r       <= step_r + 5'd1;
      end
    end
  end

  // code table and table bus
  logic                    ram_ce;
  logic                    ram_we;
  logic [ CODE_ADDR_W-1:0] ram_addr;
  logic [CODE_ENTRY_W-1:0] ram_wdata;
  logic [CODE_ENTRY_W-1:0] ram_rdata;
  logic                    bus_take;
  logic                    bus_inside;
  logic                    bus_refused;
  logic                    bus_ack_r;
  logic                    bus_err_r;
  logic                    bus_read_r;
  logic [ CODE_ADDR_W-1:0] bus_addr;

  assign bus_addr = {i_tbus_req.index[7:6], i_tbus_req.index[3:0]};
  assign bus_inside = (i_tbus_req.index[15:8] == '0) &&
      ((i_tbus_req.index[7:6] == 2'(FIELD_SEGMENTS)) ? (i_tbus_req.index[5:4] == '0) :
                                                       (i_tbus_req.index[5:3] == '0));
  assign bus_refused = i_tbus_req.write && i_dp_rst_n;
  assign bus_take = i_tbus_req.valid && (i_tbus_req.table_id == TABLE_TMCC_CODES) && !bus_ack_r &&
      !parse_read;

  assign ram_ce = parse_read || (bus_take && bus_inside && !bus_refused);
  assign ram_we = !parse_read && i_tbus_req.write;
  assign ram_addr = parse_read ? parse_addr : bus_addr;
  assign ram_wdata = {i_tbus_req.wdata[7], i_tbus_req.wdata[3:0]};

  zk_spram #(
      .DEPTH(CODE_ENTRIES),
      .WIDTH(CODE_ENTRY_W)
  ) u_codes (
      .i_clk  (i_clk),
      .i_test_mode(i_test_mode),
      .i_ce   (ram_ce),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata),
      .i_sleep(1'b0)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bus_ack_r  <= 1'b0;
      bus_err_r  <= 1'b0;
      bus_read_r <= 1'b0;
    end else begin
      bus_ack_r  <= bus_take;
      bus_err_r  <= bus_take && (!bus_inside || bus_refused);
      bus_read_r <= bus_take && bus_inside && !i_tbus_req.write;
    end
  end

  always_comb begin
    o_tbus_rsp = TBUS_RSP_IDLE;
    o_tbus_rsp.ack = bus_ack_r;
    o_tbus_rsp.err = bus_err_r;
    if (bus_read_r) begin
      o_tbus_rsp.rdata[7]   = ram_rdata[4];
      o_tbus_rsp.rdata[3:0] = ram_rdata[3:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (data_valid_r) begin
      entries_r[data_step_r] <= ram_rdata;
    end
  end

  // received sets
  zk_param_set_t received_r      [2];
  marks_t        received_marks_r[2];

  function automatic zk_layer_param_t build_layer(
      input logic [LAYER_BITS-1:0] bits, input logic [4:0] segments, input logic [3:0] modulation,
      input logic [3:0] rate, input logic [2:0] interleave);
    zk_layer_param_t layer;
    layer.modulation = MOD_NONE;
    layer.rate = RATE_NONE;
    layer.interleave = '0;
    layer.segments = '0;
    if (bits != '1) begin
      if (modulation[3] && rate[3] && interleave[2] && segments[4]) begin
        layer.modulation = zk_mod_e'(modulation[2:0]);
        layer.rate = zk_rate_e'(rate[2:0]);
        layer.interleave = interleave[1:0];
      end
      if (segments[4]) begin
        layer.segments = segments[3:0];
      end
    end
    return layer;
  endfunction

  always_ff @(posedge i_clk) begin
    if (build_r) begin
      for (int set = 0; set < 2; set++) begin
        received_r[set].partial_rx <= 1'b0;
        received_r[set].partial <= i_bits[(set==0)?B_CURRENT : B_NEXT];
        for (int layer = 0; layer < LAYERS_MAX; layer++) begin
          received_r[set].layer[layer] <= build_layer(
              layer_bits[set][layer],
              entries_r[(set*LAYERS_MAX+layer)*CODE_FIELDS+3],
              {
                entries_r[(set*LAYERS_MAX+layer)*CODE_FIELDS+0][4],
                entries_r[(set*LAYERS_MAX+layer)*CODE_FIELDS+0][2:0]
              },
              {
                entries_r[(set*LAYERS_MAX+layer)*CODE_FIELDS+1][4],
                entries_r[(set*LAYERS_MAX+layer)*CODE_FIELDS+1][2:0]
              },
              {
                entries_r[(set*LAYERS_MAX+layer)*CODE_FIELDS+2][4],
                entries_r[(set*LAYERS_MAX+layer)*CODE_FIELDS+2][1:0]
              }
          );
          received_marks_r[set][layer] <= (layer_bits[set][layer] != '1) && !(
              entries_r[(set*LAYERS_MAX+layer)*CODE_FIELDS+0][4] &&
              entries_r[(set*LAYERS_MAX+layer)*CODE_FIELDS+1][4] &&
              entries_r[(set*LAYERS_MAX+layer)*CODE_FIELDS+2][4] &&
              entries_r[(set*LAYERS_MAX+layer)*CODE_FIELDS+3][4]);
        end
      end
    end
  end

  logic [3:0] countdown;
  logic [1:0] system;
  logic       alarm;

  assign countdown = {
    i_bits[B_COUNTDOWN], i_bits[B_COUNTDOWN+1], i_bits[B_COUNTDOWN+2], i_bits[B_COUNTDOWN+3]
  };
  assign system = {i_bits[B_SYSTEM], i_bits[B_SYSTEM+1]};
  assign alarm = i_bits[B_ALARM];

  // readings
  zk_param_set_t       in_use_r;
  logic                set_known_r;
  logic                forced_r;
  logic                partial_rx_r;
  zk_param_set_t       next_r;
  marks_t              next_marks_r;
  logic                next_known_r;
  zk_param_set_t       next_candidate_r;
  logic                next_candidate_valid_r;
  zk_param_set_t       current_candidate_r;
  logic                current_candidate_valid_r;
  logic                queued_r;
  zk_param_set_t       queued_set_r;
  marks_t              queued_marks_r;
  logic          [3:0] prediction_r;
  logic          [3:0] prediction;
  logic          [1:0] confirms_r;
  logic                disagree_r;
  logic                trusted_r;
  logic                armed_r;
  logic                alarm_r;
  logic                alarm_candidate_r;
  logic                alarm_candidate_valid_r;
  logic          [1:0] system_r;
  logic          [1:0] system_candidate_r;
  logic                system_candidate_valid_r;

  logic                resync;
  assign resync = !i_erased.countdown && (countdown != prediction) && disagree_r;

  assign prediction = (prediction_r == '0 || prediction_r == COUNT_IDLE) ? COUNT_IDLE :
      prediction_r - 4'd1;

  // switch selection
  logic                 commit_pending_r;
  logic                 take_countdown;
  logic                 take_commit;
  logic                 take_queued;
  logic                 switch_now;
  zk_param_set_t        switch_set;
  zk_switch_src_e       switch_source;
  zk_epoch_t            epoch_r;
  zk_param_set_t        published_r         [2];
  zk_switch_src_e [1:0] source_r;
  logic                 switched_r;
  logic                 switched_mismatch_r;
  logic                 switched_marks_r;
  logic                 switched_planned_r;
  logic                 mismatch_nxt;
  logic                 marks_nxt;
  logic                 receive_partial;

  assign take_countdown = i_boundary && armed_r && next_known_r && !forced_r;
  assign take_commit = commit_pending_r && !take_countdown && (i_boundary || !i_frame_valid);
  assign take_queued = i_boundary && queued_r && !forced_r && !take_countdown && !take_commit;
  assign switch_now = take_countdown || take_commit || take_queued;

  always_comb begin
    switch_set = in_use_r;
    switch_source = SWITCH_COUNTDOWN;
    mismatch_nxt = 1'b0;
    marks_nxt = 1'b0;
    if (take_countdown) begin
      switch_set = next_r;
      marks_nxt  = next_marks_r != '0;
    end else if (take_commit) begin
      switch_source = SWITCH_COMMIT;
      if (i_force.params_en) begin
        switch_set = i_force.params;
      end
    end else begin
      switch_set = queued_set_r;
      mismatch_nxt = set_known_r;
      marks_nxt = queued_marks_r != '0;
    end

    // the receive choice is published, never held in the set in use
    switch_set.partial_rx = 1'b0;
    receive_partial = take_commit ? i_force.params.partial_rx : partial_rx_r;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      in_use_r            <= '0;
      set_known_r         <= 1'b0;
      forced_r            <= 1'b0;
      partial_rx_r        <= 1'b0;
      commit_pending_r    <= 1'b0;
      epoch_r             <= '0;
      published_r[0]      <= '0;
      published_r[1]      <= '0;
      source_r            <= '0;
      switched_r          <= 1'b0;
      switched_mismatch_r <= 1'b0;
      switched_marks_r    <= 1'b0;
      switched_planned_r  <= 1'b0;
    end else begin
      switched_r <= switch_now;
      if (switch_now) begin
        switched_mismatch_r <= mismatch_nxt;
        switched_marks_r    <= marks_nxt;
        switched_planned_r  <= take_countdown || (take_commit && i_boundary);
      end
      if (i_commit) begin
        commit_pending_r <= 1'b1;
      end else if (take_commit) begin
        commit_pending_r <= 1'b0;
      end
      if (switch_now) begin
        in_use_r <= switch_set;
        epoch_r <= epoch_r + 1'b1;
        published_r[~epoch_r[0]] <= switch_set;
        // partial reception needs a partial-reception segment on air
        published_r[~epoch_r[0]].partial_rx <= receive_partial && switch_set.partial;
        source_r[~epoch_r[0]] <= switch_source;
      end
      if (take_commit) begin
        partial_rx_r <= i_force.params.partial_rx;
        forced_r     <= i_force.params_en;
        if (i_force.params_en || forced_r) begin
          set_known_r <= 1'b0;
        end
      end else if (take_countdown || take_queued) begin
        set_known_r <= 1'b1;
      end
    end
  end

  // field decisions once per frame, from the frame of the first sync match on
  always_ff @(posedge i_clk) begin
    if (!rst_n || !i_frame_tracked) begin
      next_r                    <= '0;
      next_marks_r              <= '0;
      next_known_r              <= 1'b0;
      next_candidate_r          <= '0;
      next_candidate_valid_r    <= 1'b0;
      current_candidate_r       <= '0;
      current_candidate_valid_r <= 1'b0;
      queued_r                  <= 1'b0;
      queued_set_r              <= '0;
      queued_marks_r            <= '0;
      prediction_r              <= COUNT_IDLE;
      confirms_r                <= '0;
      disagree_r                <= 1'b0;
      trusted_r                 <= 1'b0;
      armed_r                   <= 1'b0;
      alarm_candidate_r         <= 1'b0;
      alarm_candidate_valid_r   <= 1'b0;
      system_candidate_r        <= '0;
      system_candidate_valid_r  <= 1'b0;
    end else if (decide_r) begin
      // countdown flywheel
      prediction_r <= prediction;
      if (!i_erased.countdown) begin
        if (countdown == prediction) begin
          disagree_r <= 1'b0;
          if (confirms_r == 2'd1) begin
            trusted_r <= 1'b1;
          end
          if (confirms_r != 2'd2) begin
            confirms_r <= confirms_r + 2'd1;
          end
        end else if (disagree_r) begin
          prediction_r <= countdown;
          disagree_r   <= 1'b0;
          confirms_r   <= '0;
          trusted_r    <= 1'b0;
        end else begin
          // a disagreement breaks the run, trust needs two confirmations in a row
          disagree_r <= 1'b1;
          confirms_r <= '0;
        end
      end
      armed_r <= (prediction == '0) && !resync &&
          (trusted_r || (!i_erased.countdown && countdown == prediction && confirms_r == 2'd1));

      // next set
      if (!i_erased.next) begin
        next_candidate_r       <= received_r[1];
        next_candidate_valid_r <= 1'b1;
        if (next_candidate_valid_r && received_r[1] == next_candidate_r) begin
          next_r       <= received_r[1];
          next_marks_r <= received_marks_r[1];
          next_known_r <= 1'b1;
        end
      end

      // current-set check
      if (!i_erased.current && !forced_r) begin
        if (received_r[0] == in_use_r) begin
          current_candidate_valid_r <= 1'b0;
          queued_r <= 1'b0;
        end else begin
          current_candidate_r       <= received_r[0];
          current_candidate_valid_r <= 1'b1;
          if (current_candidate_valid_r && received_r[0] == current_candidate_r) begin
            queued_r       <= 1'b1;
            queued_set_r   <= received_r[0];
            queued_marks_r <= received_marks_r[0];
          end
        end
      end

      // alarm and system
      if (!i_erased.alarm) begin
        alarm_candidate_r       <= alarm;
        alarm_candidate_valid_r <= 1'b1;
      end
      if (!i_erased.system) begin
        system_candidate_r       <= system;
        system_candidate_valid_r <= 1'b1;
      end
    end else if (i_boundary) begin
      armed_r <= 1'b0;
      // a countdown that has run out reads as idle from the wrap on
      if (prediction_r == '0) begin
        prediction_r <= COUNT_IDLE;
      end
      if (switch_now) begin
        queued_r <= 1'b0;
        current_candidate_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      alarm_r  <= 1'b0;
      system_r <= '0;
    end else if (decide_r && i_frame_tracked) begin
      if (!i_erased.alarm && alarm_candidate_valid_r && alarm == alarm_candidate_r) begin
        alarm_r <= alarm;
      end
      if (!i_erased.system && system_candidate_valid_r && system == system_candidate_r) begin
        system_r <= system;
      end
    end
  end

  // events, one cycle after the switch
  logic          [LAYERS_MAX-1:0] restart_r;
  logic          [LAYERS_MAX-1:0] layer_switch_r;
  logic                           switch_event_r;
  logic                           mismatch_event_r;
  logic                           code_event_r;
  zk_param_set_t                  old_set;
  zk_param_set_t                  new_set;

  assign new_set = published_r[epoch_r[0]];
  assign old_set = published_r[~epoch_r[0]];

  // layers b and c start afresh when partial reception ends
  logic resumed;
  assign resumed = old_set.partial_rx && !new_set.partial_rx;

  // a layer changed at a planned boundary switch flushes its old stream
  logic [LAYERS_MAX-1:0] changed;
  logic [LAYERS_MAX-1:0] afresh;

  always_comb begin
    for (int layer = 0; layer < LAYERS_MAX; layer++) begin
      changed[layer] = (old_set.layer[layer] != new_set.layer[layer]) ||
          (layer_start(old_set, layer) != layer_start(new_set, layer));
      afresh[layer] = (layer != int'(LAYER_A)) && resumed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      restart_r        <= '0;
      layer_switch_r   <= '0;
      switch_event_r   <= 1'b0;
      mismatch_event_r <= 1'b0;
      code_event_r     <= 1'b0;
    end else begin
      switch_event_r   <= switched_r;
      mismatch_event_r <= switched_r && switched_mismatch_r;
      code_event_r     <= switched_r && switched_marks_r;
      for (int layer = 0; layer < LAYERS_MAX; layer++) begin
        restart_r[layer] <= switched_r && ((changed[layer] && !switched_planned_r) ||
                                           afresh[layer]);
        layer_switch_r[layer] <= switched_r && changed[layer] && switched_planned_r &&
            !afresh[layer];
      end
    end
  end

  assign o_epoch = epoch_r;
  assign o_param_sets[0] = published_r[0];
  assign o_param_sets[1] = published_r[1];
  assign o_switch_source = source_r;
  assign o_layer_restart = restart_r;
  assign o_layer_switch = layer_switch_r;
  assign o_param_switch = switch_event_r;
  assign o_param_mismatch = mismatch_event_r;
  assign o_cfg_tmcc_code = code_event_r;

  always_comb begin
    o_info = '0;
    o_info.current = in_use_r;
    o_info.next = next_r;
    o_info.countdown = prediction_r;
    o_info.epoch = epoch_r;
    o_info.alarm = alarm_r;
    o_info.system = system_r;
  end

  // The readings return to their reset values in the first clock without frame tracking.
  // The flag marks that clock as taken, so the unit gate can close while tracking stays off.
  logic untracked_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      untracked_r <= 1'b1;
    end else begin
      untracked_r <= !i_frame_tracked;
    end
  end

  assign o_busy = parse_busy_r || data_valid_r || build_r || decide_r || switched_r
      || switch_event_r || mismatch_event_r || code_event_r || (restart_r != '0)
      || (layer_switch_r != '0) || (commit_pending_r && !i_frame_valid)
      || (!i_frame_tracked && !untracked_r);

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!rst_n) switched_r |=> !switched_r);
  assert property (@(posedge i_clk) disable iff (!rst_n) (o_layer_restart & o_layer_switch) == '0);
  assert property (@(posedge i_clk) disable iff (!rst_n) i_parse |-> !parse_busy_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tbus_rsp.ack |=> !o_tbus_rsp.ack);
  assert property (@(posedge i_clk) disable iff (!rst_n) $countones(
      switch_now
  ) <= 1 && !(take_countdown && take_commit));

  // the units see the set in use, and it changes whole with the epoch
  zk_param_set_t view;
  zk_param_set_t shown;
  zk_param_set_t other;
  zk_switch_src_e shown_source;
  zk_switch_src_e other_source;
  logic due_r;

  always_comb begin
    shown = published_r[epoch_r[0]];
    other = published_r[~epoch_r[0]];
    shown_source = source_r[epoch_r[0]];
    other_source = source_r[~epoch_r[0]];
    view = shown;
    view.partial_rx = 1'b0;
  end

  // a trusted flywheel at 0 arms the switch, also when the frame's countdown field is erased
  always_ff @(posedge i_clk) begin
    if (!rst_n || !i_frame_tracked) begin
      due_r <= 1'b0;
    end else if (decide_r) begin
      due_r <= trusted_r && (prediction == '0) &&
          (i_erased.countdown || !disagree_r || countdown == '0);
    end else if (i_boundary) begin
      due_r <= 1'b0;
    end
  end

  a_view_in_use :
  assert property (@(posedge i_clk) disable iff (!rst_n) view == in_use_r);
  a_sets_with_epoch :
  assert property (@(posedge i_clk) disable iff (!rst_n) !switch_now |=> ($stable(
      epoch_r
  ) && $stable(
      shown
  ) && $stable(
      other
  ) && $stable(
      source_r
  ) && $stable(
      in_use_r
  )));
  a_old_set_kept :
  assert property (@(posedge i_clk) disable iff (!rst_n) switch_now |=> (epoch_r == $past(
      epoch_r
  ) + 1'b1 && other == $past(
      shown
  ) && other_source == $past(
      shown_source
  )));
  a_switch_at_boundary :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      switch_now |-> (i_boundary || (commit_pending_r && !i_frame_valid)));
  a_tmcc_switch_at_boundary :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      (switch_now && switch_source == SWITCH_COUNTDOWN) |-> i_boundary);
  a_countdown_at_wrap :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      take_countdown |-> (i_boundary && prediction_r == '0));
  a_countdown_brings_next :
  assert property (@(posedge i_clk) disable iff (!rst_n) take_countdown |=> (in_use_r == $past(
      next_r
  ) && prediction_r == COUNT_IDLE));
  a_wrap :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      (i_boundary && !decide_r && prediction_r == '0) |=> (prediction_r == COUNT_IDLE));
  a_armed_switch :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      (due_r && i_boundary && next_known_r && !forced_r) |-> take_countdown);
  a_commit_waits :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      (take_countdown && commit_pending_r) |=> commit_pending_r);
`endif

endmodule
