module zk_pilot_decide
  import zk_build_pkg::*;
  import zk_pkg::*;
  import zk_pilot_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_restart,
    input  logic                             i_drain,
    input  logic                             i_decide,
    input  logic                             i_apply,
    input  logic                             i_symbol_start,
    input  logic                             i_usable,
    input  logic                             i_impulse,
    input  logic                             i_prev_impulse,
    input  logic signed     [     ACC_W-1:0] i_metric         [CANDIDATES],
    input  logic signed     [     ACC_W-1:0] i_metric_cross   [CANDIDATES],
    input  logic            [     ACC_W-1:0] i_power          [         4],
    input  logic            [SP_COUNT_W-1:0] i_count          [         4],
    input  logic                             i_unknown,
    input  logic                             i_frame_valid,
    input  logic                             i_frame_load,
    input  logic                             i_frame_force,
    input  logic            [           7:0] i_frame_seq,
    input  logic            [           7:0] i_frame_symbol,
    input  logic            [           3:0] i_hyst_offset,
    input  logic            [           3:0] i_hyst_sp,
    input  zk_param_set_t                    i_param_sets     [         2],
    input  zk_epoch_t                        i_epoch,
    output logic                             o_scan_done,
    output logic                             o_measure,
    output logic                             o_group_start,
    output logic                             o_offset_lock_nxt,
    output logic                             o_offset_valid,
    output logic signed     [           6:0] o_offset,
    output logic                             o_offset_lock,
    output logic                             o_sp_lock,
    output logic            [           7:0] o_symbol,
    output logic            [           7:0] o_symbol_seq,
    output logic                             o_frame_start,
    output zk_frame_t                        o_frame,
    output zk_epoch_t                        o_epoch,
    output zk_layer_param_t [LAYERS_MAX-1:0] o_layers
);

  localparam int CAND_W = 7;
  localparam logic [CAND_W-1:0] CAND_LAST = CAND_W'(unsigned'(CANDIDATES - 1));
  localparam logic [7:0] FRAME_LAST = 8'(SYMBOLS_PER_FRAME - 1);

  // offset argmax over 2 |A| + 3 |B|, first maximum wins
  localparam int SCORE_W = ACC_W + 2;

  function automatic logic [SCORE_W-1:0] magnitude(input logic signed [ACC_W-1:0] value);
    return SCORE_W'(unsigned'(value[ACC_W-1] ? -value : value));
  endfunction

  logic [CAND_W-1:0] fetch_r;
  logic fetch_more_r;
  logic fetch_valid_r;
  logic [CAND_W-1:0] fetch_cand_r;
  logic signed [ACC_W-1:0] fetch_axis_r;
  logic signed [ACC_W-1:0] fetch_cross_r;
  logic score_valid_r;
  logic [CAND_W-1:0] score_cand_r;
  logic [SCORE_W-1:0] score_r;
  logic [CAND_W-1:0] best_r;
  logic [SCORE_W-1:0] best_score_r;
  logic scan_done_r;
  logic [SCORE_W-1:0] axis_size;
  logic [SCORE_W-1:0] cross_size;

  assign axis_size  = magnitude(fetch_axis_r);
  assign cross_size = magnitude(fetch_cross_r);

  // The candidate is fetched, scored and compared in three clocks to keep the
  // 65-to-1 multiplexers, the score adder and the compare apart.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_more_r  <= 1'b0;
      fetch_valid_r <= 1'b0;
      score_valid_r <= 1'b0;
      scan_done_r   <= 1'b0;
    end else if (i_drain) begin
      fetch_r <= '0;
      fetch_more_r <= 1'b1;
      fetch_valid_r <= 1'b0;
      score_valid_r <= 1'b0;
      best_r <= '0;
      best_score_r <= '0;
      scan_done_r <= 1'b0;
    end else if (i_decide && !scan_done_r) begin
      fetch_valid_r <= fetch_more_r;
      if (fetch_more_r) begin
        fetch_cand_r <= fetch_r;
        fetch_axis_r <= i_metric[fetch_r];
        fetch_cross_r <= i_metric_cross[fetch_r];
        fetch_r <= fetch_r + 7'd1;
        fetch_more_r <= (fetch_r != CAND_LAST);
      end

      score_valid_r <= fetch_valid_r;
      score_cand_r <= fetch_cand_r;
      score_r <= (axis_size << 1) + cross_size + (cross_size << 1);

      if (score_valid_r) begin
        if (score_r > best_score_r) begin
          best_r <= score_cand_r;
          best_score_r <= score_r;
        end
        if (score_cand_r == CAND_LAST) begin
          scan_done_r <= 1'b1;
        end
      end
    end
  end

  assign o_scan_done = scan_done_r;

  // SP powers on a common scale, Q(j) = P(j) times the counts of the other three, one
  // candidate per clock
  localparam int PAIR_W = 2 * SP_COUNT_W;
  localparam int OTHER_W = 3 * SP_COUNT_W;
  localparam int OTHER_LOW_W = OTHER_W / 2;
  localparam int SCALED_W = ACC_W + OTHER_W;
  localparam int SUM_W = SCALED_W + 3;

  logic [2:0] sp_step_r;
  logic [3:0] sp_valid_r;
  logic [1:0] sp_cand_r[4];
  logic [PAIR_W-1:0] count_pair_r;
  logic [SP_COUNT_W-1:0] count_third_r;
  logic [OTHER_W-1:0] other_r;
  logic [ACC_W+OTHER_LOW_W-1:0] part_low_r;
  logic [SCALED_W-OTHER_LOW_W-1:0] part_high_r;
  logic [SCALED_W-1:0] scaled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sp_step_r  <= '0;
      sp_valid_r <= '0;
    end else if (i_drain) begin
      sp_step_r  <= '0;
      sp_valid_r <= '0;
    end else if (i_decide) begin
      sp_valid_r <= {sp_valid_r[2:0], !sp_step_r[2]};
      if (!sp_step_r[2]) begin
        sp_step_r <= sp_step_r + 3'd1;
      end
    end
  end

  // The product is split at half width to keep each multiplier within a clock.
  always_ff @(posedge i_clk) begin
    if (i_decide && !sp_step_r[2]) begin
      sp_cand_r[0] <= sp_step_r[1:0];
      count_pair_r <= PAIR_W'(i_count[sp_step_r[1:0]^2'd1]) * PAIR_W'(i_count[sp_step_r[1:0]^2'd2]);
      count_third_r <= i_count[sp_step_r[1:0]^2'd3];
    end
    if (sp_valid_r[0]) begin
      sp_cand_r[1] <= sp_cand_r[0];
      other_r <= OTHER_W'(count_pair_r) * OTHER_W'(count_third_r);
    end
    if (sp_valid_r[1]) begin
      sp_cand_r[2] <= sp_cand_r[1];
      part_low_r <= (ACC_W + OTHER_LOW_W)'(i_power[sp_cand_r[1]]) *
          (ACC_W + OTHER_LOW_W)'(other_r[OTHER_LOW_W-1:0]);
      part_high_r <= (SCALED_W - OTHER_LOW_W)'(i_power[sp_cand_r[1]]) *
          (SCALED_W - OTHER_LOW_W)'(other_r[OTHER_W-1:OTHER_LOW_W]);
    end
    if (sp_valid_r[2]) begin
      sp_cand_r[3] <= sp_cand_r[2];
      scaled_r <= SCALED_W'(part_low_r) + (SCALED_W'(part_high_r) << OTHER_LOW_W);
    end
  end

  // largest, second and smallest, first maximum wins
  logic [1:0] sp_best_r;
  logic [SCALED_W-1:0] best_value_r;
  logic [SCALED_W-1:0] second_value_r;
  logic [SCALED_W-1:0] least_value_r;

  always_ff @(posedge i_clk) begin
    if (i_drain) begin
      sp_best_r <= '0;
      best_value_r <= '0;
      second_value_r <= '0;
      least_value_r <= '1;
    end else if (sp_valid_r[3]) begin
      if (scaled_r > best_value_r) begin
        sp_best_r <= sp_cand_r[3];
        best_value_r <= scaled_r;
        second_value_r <= best_value_r;
      end else if (scaled_r > second_value_r) begin
        second_value_r <= scaled_r;
      end
      if (scaled_r < least_value_r) begin
        least_value_r <= scaled_r;
      end
    end
  end

  // With a position of unknown layout counted, the largest must lead the second by four
  // times the spread of the other three and by 1/32 of the second, because a differential
  // segment of unknown layout adds data carriers that no SP stands out from.
  logic [SUM_W-1:0] spread_left;
  logic [SUM_W-1:0] spread_right;
  logic [SCALED_W-1:0] lead_floor;
  logic sp_found_r;
  assign spread_left  = SUM_W'(best_value_r) + (SUM_W'(least_value_r) << 2);
  assign spread_right = SUM_W'(second_value_r) + (SUM_W'(second_value_r) << 2);
  assign lead_floor   = second_value_r + (second_value_r >> 5);

  always_ff @(posedge i_clk) begin
    if (i_decide) begin
      sp_found_r <= (best_value_r > second_value_r) &&
          (!i_unknown || ((spread_left > spread_right) && (best_value_r > lead_floor)));
    end
  end

  // lock state
  logic offset_lock_r;
  logic [1:0] offset_agree_r;
  logic [3:0] offset_fail_r;
  logic [1:0] settle_r;
  logic [1:0] offset_count_r;
  logic measure;
  logic sp_lock_r;
  logic [1:0] sp_agree_r;
  logic [3:0] sp_fail_r;
  logic sp_prev_valid_r;
  logic [1:0] sp_prev_r;
  logic [7:0] seq_r;
  logic [7:0] symbol_r;
  logic force_pending_r;
  logic force_armed_r;
  logic [7:0] force_symbol_r;
  logic load_pending_r;
  logic [7:0] load_seq_r;
  logic [7:0] load_symbol_r;

  // decisions of the symbol
  logic signed [CAND_W-1:0] offset_best;
  logic [3:0] hyst_offset;
  logic [3:0] hyst_sp;
  logic offset_lock_nxt;
  logic [1:0] offset_agree_nxt;
  logic [3:0] offset_fail_nxt;
  logic [1:0] settle_nxt;
  logic report;
  logic sp_lock_nxt;
  logic [1:0] sp_agree_nxt;
  logic [3:0] sp_fail_nxt;
  logic sp_prev_valid_nxt;
  logic [1:0] sp_prev_nxt;
  logic [7:0] symbol_base;
  logic [7:0] symbol_nxt;
  logic [8:0] load_sum;
  logic [7:0] load_distance;

  assign offset_best = $signed(best_r) - CAND_W'(OFFSET_MAX);
  assign measure = i_usable && !i_impulse && !i_prev_impulse && (settle_r == '0);
  assign hyst_offset = (i_hyst_offset == '0) ? 4'd1 : i_hyst_offset;
  assign hyst_sp = (i_hyst_sp == '0) ? 4'd1 : i_hyst_sp;
  assign load_distance = seq_r - load_seq_r;
  assign load_sum = {1'b0, load_symbol_r} + {1'b0, load_distance};

  always_comb begin
    offset_lock_nxt = offset_lock_r;
    offset_agree_nxt = offset_agree_r;
    offset_fail_nxt = offset_fail_r;
    settle_nxt = (settle_r != '0) ? settle_r - 2'd1 : settle_r;
    report = 1'b0;
    if (measure && (offset_count_r == 2'(unsigned'(OFFSET_SYMBOLS - 1)))) begin
      if (!offset_lock_r) begin
        if (offset_best == '0) begin
          offset_agree_nxt = offset_agree_r + 2'd1;
          if (offset_agree_r + 2'd1 >= 2'(unsigned'(LOCK_CONFIRM))) begin
            offset_lock_nxt  = 1'b1;
            offset_agree_nxt = '0;
            offset_fail_nxt  = '0;
          end
        end else begin
          report = 1'b1;
          offset_agree_nxt = '0;
          settle_nxt = 2'(SETTLE_SYMBOLS);
        end
      end else if (offset_best != '0) begin
        offset_fail_nxt = offset_fail_r + 4'd1;
        if (offset_fail_r + 4'd1 >= hyst_offset) begin
          offset_lock_nxt  = 1'b0;
          offset_fail_nxt  = '0;
          offset_agree_nxt = '0;
        end
      end else begin
        offset_fail_nxt = '0;
      end
    end
  end

  // symbol index
  always_comb begin
    if (force_armed_r) begin
      symbol_base = force_symbol_r;
    end else if (i_frame_valid && load_pending_r) begin
      if (load_sum >= 9'd408) begin
        symbol_base = 8'(load_sum - 9'd408);
      end else if (load_sum >= 9'd204) begin
        symbol_base = 8'(load_sum - 9'd204);
      end else begin
        symbol_base = 8'(load_sum);
      end
    end else begin
      symbol_base = (symbol_r == FRAME_LAST) ? 8'd0 : symbol_r + 8'd1;
    end
  end

  always_comb begin
    logic prev_known;
    sp_lock_nxt = sp_lock_r;
    sp_agree_nxt = sp_agree_r;
    sp_fail_nxt = sp_fail_r;
    sp_prev_valid_nxt = sp_prev_valid_r && i_usable;
    sp_prev_nxt = sp_prev_r;
    prev_known = sp_prev_valid_r && i_usable;
    if (!offset_lock_nxt) begin
      sp_lock_nxt = 1'b0;
      sp_agree_nxt = '0;
      sp_fail_nxt = '0;
      sp_prev_valid_nxt = 1'b0;
    end else if (!i_impulse) begin
      if (!sp_lock_r) begin
        if (sp_found_r && prev_known && (sp_best_r == sp_prev_r + 2'd1)) begin
          sp_agree_nxt = sp_agree_r + 2'd1;
          if (sp_agree_r + 2'd1 >= 2'(unsigned'(LOCK_CONFIRM))) begin
            sp_lock_nxt  = 1'b1;
            sp_agree_nxt = '0;
            sp_fail_nxt  = '0;
          end
        end else begin
          sp_agree_nxt = '0;
        end
        sp_prev_nxt = sp_best_r;
        sp_prev_valid_nxt = sp_found_r;
      end else if (sp_best_r != symbol_base[1:0]) begin
        sp_fail_nxt = sp_fail_r + 4'd1;
        if (sp_fail_r + 4'd1 >= hyst_sp) begin
          sp_lock_nxt  = 1'b0;
          sp_fail_nxt  = '0;
          sp_agree_nxt = '0;
        end
      end else if (sp_found_r) begin
        sp_fail_nxt = '0;
      end
    end
    symbol_nxt = symbol_base;
    if (!i_frame_valid && !sp_lock_nxt && sp_found_r) begin
      symbol_nxt = {symbol_base[7:2], sp_best_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offset_lock_r <= 1'b0;
      offset_agree_r <= '0;
      offset_fail_r <= '0;
      settle_r <= '0;
      offset_count_r <= '0;
      sp_lock_r <= 1'b0;
      sp_agree_r <= '0;
      sp_fail_r <= '0;
      sp_prev_valid_r <= 1'b0;
      seq_r <= '0;
      symbol_r <= '0;
      o_frame_start <= 1'b0;
      o_frame <= '0;
      o_epoch <= '0;
      o_layers <= '0;
      o_offset_valid <= 1'b0;
    end else begin
      o_offset_valid <= 1'b0;
      if (i_apply) begin
        offset_lock_r <= offset_lock_nxt;
        offset_agree_r <= offset_agree_nxt;
        offset_fail_r <= offset_fail_nxt;
        settle_r <= settle_nxt;
        if (measure) begin
          offset_count_r <= offset_count_r + 2'd1;
        end
        sp_lock_r <= sp_lock_nxt;
        sp_agree_r <= sp_agree_nxt;
        sp_fail_r <= sp_fail_nxt;
        sp_prev_valid_r <= sp_prev_valid_nxt;
        sp_prev_r <= sp_prev_nxt;
        symbol_r <= symbol_nxt;
        o_symbol_seq <= seq_r;
        seq_r <= seq_r + 8'd1;
        o_frame_start <= i_frame_valid && (symbol_nxt == '0);
        if (i_frame_valid && (symbol_nxt == '0)) begin
          o_frame <= o_frame + 1'b1;
        end
        if (!i_frame_valid || (symbol_nxt == '0)) begin
          o_epoch  <= i_epoch;
          o_layers <= i_param_sets[i_epoch[0]].layer;
        end
        if (report) begin
          o_offset_valid <= 1'b1;
          o_offset <= offset_best;
        end
      end

      // stages 2 and 3 start over after a loss of stage 1
      if (i_restart) begin
        offset_lock_r <= 1'b0;
        offset_agree_r <= '0;
        offset_fail_r <= '0;
        settle_r <= '0;
        offset_count_r <= '0;
        sp_lock_r <= 1'b0;
        sp_agree_r <= '0;
        sp_fail_r <= '0;
        sp_prev_valid_r <= 1'b0;
        o_offset_valid <= 1'b0;
      end
    end
  end

  // frame timing requests
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      force_pending_r <= 1'b0;
      force_armed_r   <= 1'b0;
      load_pending_r  <= 1'b0;
    end else begin
      if (i_symbol_start) begin
        force_armed_r   <= force_pending_r;
        force_pending_r <= i_frame_force;
      end else if (i_frame_force) begin
        force_pending_r <= 1'b1;
      end
      if (i_apply) begin
        force_armed_r <= 1'b0;
      end
      if (i_frame_load) begin
        load_pending_r <= 1'b1;
      end else if (i_apply) begin
        load_pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_frame_force) begin
      force_symbol_r <= i_frame_symbol;
    end
    if (i_frame_load) begin
      load_seq_r <= i_frame_seq;
      load_symbol_r <= i_frame_symbol;
    end
  end

  assign o_measure = measure;
  assign o_group_start = (offset_count_r == '0);
  assign o_offset_lock_nxt = offset_lock_nxt;
  assign o_offset_lock = offset_lock_r;
  assign o_sp_lock = sp_lock_r;
  assign o_symbol = symbol_r;

`ifndef SYNTHESIS
  a_scan_before_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apply |-> scan_done_r);
  a_sp_before_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apply |-> (sp_step_r[2] && (sp_valid_r == '0)));
  a_scan_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_decide && !scan_done_r && fetch_more_r) |-> (fetch_r <= CAND_LAST));
`endif

endmodule
