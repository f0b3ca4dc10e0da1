module zk_sync_search
  import zk_build_pkg::*;
  import zk_pkg::*;
  import zk_sync_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_test_mode,
    input  logic                        i_valid,
    input  logic         [   SUM_W-1:0] i_mag,
    input  zk_sync_sum_t                i_sum,
    input  logic                        i_full,
    input  logic                        i_counted,
    input  logic                        i_busy,
    input  logic         [ENERGY_W-1:0] i_average,
    input  logic         [         7:0] i_threshold,
    input  logic         [         3:0] i_hysteresis,
    input  logic                        i_held,
    input  logic                        i_force_mode_en,
    input  zk_mode_e                    i_force_mode,
    input  logic                        i_force_gi_en,
    input  zk_gi_e                      i_force_gi,
    output logic                        o_restart,
    output logic                        o_lock,
    output logic                        o_accept,
    output logic                        o_lost,
    output zk_sync_sum_t                o_peak_sum,
    output zk_mode_e                    o_mode,
    output zk_gi_e                      o_gi,
    output logic         [         3:0] o_n_log2,
    output logic         [         3:0] o_g_log2,
    output logic         [PERIOD_W-1:0] o_period,
    output logic         [PERIOD_W-1:0] o_timing,
    output logic                        o_sample_valid,
    output logic         [PERIOD_W-1:0] o_position,
    output logic                        o_busy
);

  localparam int HYPOTHESES = 12;
  localparam int HYP_W = 4;
  localparam int THRESHOLD_W = ENERGY_W + 8;
  localparam int CONFIRM_W = 2;
  localparam int BLOCK_W = (AVERAGE_LOG2 > 0) ? AVERAGE_LOG2 : 1;
  localparam int AVERAGE_ADDR_W = $clog2(AVERAGE_DEPTH);
  localparam int COMPARE_W = ((THRESHOLD_W > AVERAGE_W) ? THRESHOLD_W : AVERAGE_W) + AVERAGE_LOG2 + 1;
  localparam int SHIFT_W = 2;

  typedef enum logic [1:0] {
    SEARCH_WAIT,
    SEARCH_RUN,
    SEARCH_LOCKED
  } zk_search_state_e;

  zk_search_state_e state_r;
  logic [HYP_W-1:0] hyp_r;
  logic [HYP_W-1:0] first_hyp;
  logic [HYP_W-1:0] next_hyp;
  logic [PERIOD_W-1:0] period_r;
  logic [PERIOD_W-1:0] tolerance_r;
  logic [PERIOD_W-1:0] pc_r;
  logic [PERIOD_W-1:0] pc_next;
  logic [AVERAGE_W-1:0] peak_r;
  logic [PERIOD_W-1:0] peak_pos_r;
  zk_sync_sum_t peak_sum_r;
  logic [PERIOD_W-1:0] reference_r;
  logic first_period_r;
  logic [CONFIRM_W-1:0] confirm_r;
  logic [SCORE_W-1:0] score_r;
  logic [SCORE_W-1:0] score_up;
  logic [SCORE_W-1:0] score_limit;
  logic [3:0] hysteresis;
  logic held_r;
  logic [THRESHOLD_W-1:0] threshold_r;
  logic [THRESHOLD_W-1:0] scaled;

  logic evaluate;
  logic [BLOCK_W-1:0] block_r;
  logic [BLOCK_W-1:0] block_end_r;
  logic [SHIFT_W-1:0] block_log2_r;
  logic block_first;
  logic block_last;
  logic [AVERAGE_W-1:0] stored_r;
  logic [AVERAGE_W-1:0] stored;
  logic sum_valid_r;
  logic [AVERAGE_W-1:0] sum_mag_r;
  logic [PERIOD_W-1:0] sum_pos_r;
  zk_sync_sum_t sum_r;
  logic sum_end_r;
  logic sum_last_r;
  logic fetch_r;
  logic fetched_r;
  logic peak_valid;
  logic higher;
  logic [AVERAGE_W-1:0] peak_nxt;
  logic [PERIOD_W-1:0] peak_pos_nxt;
  zk_sync_sum_t peak_sum_nxt;
  logic period_end;

  logic end_a_r;
  logic pass_a_r;
  logic signed [PERIOD_W+1:0] diff_a_r;
  logic [PERIOD_W-1:0] pos_a_r;
  logic end_b_r;
  logic good_b_r;
  logic pass_b_r;
  logic [PERIOD_W-1:0] pos_b_r;
  logic near;
  logic signed [PERIOD_W+1:0] diff_low;
  logic signed [PERIOD_W+1:0] diff_high;

  function automatic zk_mode_e hyp_mode(input logic [1:0] code);
    return zk_mode_e'(code);
  endfunction

  // guard lengths are tried shortest first
  function automatic zk_gi_e hyp_gi(input logic [1:0] code);
    return zk_gi_e'(~code);
  endfunction

  // an out-of-range forced mode code counts as mode 3
  function automatic logic allowed(input logic [HYP_W-1:0] hyp, input logic mode_en,
                                   input zk_mode_e mode, input logic gi_en, input zk_gi_e gi);
    zk_mode_e forced;
    forced = (mode == zk_mode_e'(2'd3)) ? MODE_3 : mode;
    return (!mode_en || hyp_mode(hyp[3:2]) == forced) && (!gi_en || hyp_gi(hyp[1:0]) == gi);
  endfunction

  // hypothesis order
  always_comb begin
    first_hyp = '0;
    for (int h = HYPOTHESES - 1; h >= 0; h--) begin
      if (allowed(
              HYP_W'(unsigned'(h)), i_force_mode_en, i_force_mode, i_force_gi_en, i_force_gi
          )) begin
        first_hyp = HYP_W'(unsigned'(h));
      end
    end
    next_hyp = first_hyp;
    for (int h = HYPOTHESES - 1; h >= 0; h--) begin
      if (HYP_W'(unsigned'(h)) > hyp_r && allowed(
              HYP_W'(unsigned'(h)), i_force_mode_en, i_force_mode, i_force_gi_en, i_force_gi
          )) begin
        next_hyp = HYP_W'(unsigned'(h));
      end
    end
  end

  // search group, clocked on the blocks of a search, on the block that loses the
  // lock and while the geometry or the waiting hypothesis is behind, so only the
  // tracking correlator and its block check run once locked
  logic search_clk;
  logic lose;
  logic [3:0] hyp_n_log2;
  logic [3:0] hyp_g_log2;
  logic stale;

  assign lose = (state_r == SEARCH_LOCKED) && end_b_r && !good_b_r && (score_up >= score_limit);

  // the geometry registers follow hyp_r one clock later
  assign hyp_n_log2 = 4'(unsigned'(FFT_LOG2_MIN)) + 4'(hyp_r[3:2]);
  assign hyp_g_log2 = hyp_n_log2 - 4'd5 + 4'(hyp_r[1:0]);
  assign stale = i_rst_n && ((o_n_log2 != hyp_n_log2) || (o_g_log2 != hyp_g_log2)
      || (state_r == SEARCH_WAIT && hyp_r != first_hyp));

  zk_idle_cg u_search_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(1'b1),
      .i_test_mode(i_test_mode),
      .i_activity(lose || (state_r == SEARCH_RUN && end_b_r) || stale),
      .o_clk     (search_clk)
  );

  always_ff @(posedge search_clk) begin
    if (!i_rst_n) begin
      hyp_r          <= '0;
      first_period_r <= 1'b1;
      confirm_r      <= '0;
    end else begin
      case (state_r)
        SEARCH_WAIT: begin
          if (!(i_valid && i_full)) begin
            hyp_r <= first_hyp;
          end
        end
        SEARCH_RUN: begin
          if (end_b_r) begin
            if (!first_period_r && good_b_r) begin
              confirm_r <= confirm_r + CONFIRM_W'(1'b1);
            end else if (pass_b_r && first_period_r) begin
              first_period_r <= 1'b0;
            end else begin
              hyp_r          <= next_hyp;
              first_period_r <= 1'b1;
              confirm_r      <= '0;
            end
          end
        end
        SEARCH_LOCKED: begin
          if (lose) begin
            hyp_r          <= first_hyp;
            first_period_r <= 1'b1;
            confirm_r      <= '0;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // hypothesis geometry
  always_ff @(posedge search_clk) begin
    logic [3:0] n_log2;
    logic [3:0] g_log2;
    n_log2 = 4'(unsigned'(FFT_LOG2_MIN)) + 4'(hyp_r[3:2]);
    g_log2 = n_log2 - 4'd5 + 4'(hyp_r[1:0]);
    if (!i_rst_n) begin
      o_n_log2    <= 4'(FFT_LOG2_MIN);
      o_g_log2    <= 4'(FFT_LOG2_MIN - 2);
      period_r    <= '0;
      tolerance_r <= '0;
      block_end_r <= '0;
      block_log2_r <= '0;
    end else begin
      o_n_log2    <= n_log2;
      o_g_log2    <= g_log2;
      period_r    <= PERIOD_W'((32'd1 << n_log2) + (32'd1 << g_log2));
      tolerance_r <= PERIOD_W'(((32'd1 << g_log2) >> 2) + 32'd2);
      if (g_log2 <= 4'(unsigned'(SHORT_GUARD_LOG2))) begin
        block_end_r  <= BLOCK_W'((32'd1 << AVERAGE_LOG2) - 32'd1);
        block_log2_r <= SHIFT_W'(unsigned'(AVERAGE_LOG2));
      end else begin
        block_end_r  <= BLOCK_W'((32'd1 << AVERAGE_LONG_LOG2) - 32'd1);
        block_log2_r <= SHIFT_W'(unsigned'(AVERAGE_LONG_LOG2));
      end
    end
  end

  // threshold T G mean power
  assign scaled = THRESHOLD_W'(i_threshold) * THRESHOLD_W'(i_average);
  always_ff @(posedge i_clk) begin
    if (i_busy) begin
      threshold_r <= scaled >> (4'd14 - o_g_log2);
    end
  end

  assign evaluate = i_valid && i_counted && (state_r != SEARCH_WAIT);
  assign period_end = (pc_r == period_r - PERIOD_W'(1'b1));
  assign pc_next = period_end ? '0 : pc_r + PERIOD_W'(1'b1);
  assign block_first = (block_r == '0);
  assign block_last = (block_r == block_end_r);

  function automatic logic [AVERAGE_W-1:0] widen(input logic [SUM_W-1:0] value);
    logic [AVERAGE_W-1:0] wide;
    wide = '0;
    wide[SUM_W-1:0] = value;
    return wide;
  endfunction

  // magnitude summed over the periods of a block
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
      fetch_r     <= 1'b0;
      fetched_r   <= 1'b0;
    end else begin
      sum_valid_r <= evaluate;
      fetch_r     <= sum_valid_r && (AVERAGE_LOG2 > 0);
      fetched_r   <= fetch_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (evaluate) begin
      sum_mag_r  <= (block_first ? '0 : stored_r) + widen(i_mag);
      sum_pos_r  <= pc_r;
      sum_r      <= i_sum;
      sum_end_r  <= period_end;
      sum_last_r <= block_last;
    end
  end

  // write this position's sum, then fetch the next position's
  if (AVERAGE_LOG2 > 0) begin : g_average
    logic ram_ce;
    logic ram_we;
    logic [AVERAGE_ADDR_W-1:0] ram_addr;

    assign ram_ce   = i_rst_n && ((sum_valid_r && !sum_last_r) || fetch_r);
    assign ram_we   = sum_valid_r;
    assign ram_addr = AVERAGE_ADDR_W'(sum_valid_r ? sum_pos_r : pc_r);

    zk_spram #(
        .DEPTH(AVERAGE_DEPTH),
        .WIDTH(AVERAGE_W)
    ) u_average (
        .i_clk  (i_clk),
        .i_test_mode(i_test_mode),
        .i_ce   (ram_ce),
        .i_we   (ram_we),
        .i_addr (ram_addr),
        .i_wdata(sum_mag_r),
        .o_rdata(stored),
        .i_sleep(1'b0)
    );
  end else begin : g_single
    assign stored = '0;
  end

  // a read after a restart is not used, because the block starts again
  always_ff @(posedge i_clk) begin
    if (fetched_r) begin
      stored_r <= stored;
    end
  end

  // peak of the block's last period
  assign peak_valid = sum_valid_r && sum_last_r;
  assign higher = (sum_pos_r == '0) || (sum_mag_r > peak_r);
  assign peak_nxt = higher ? sum_mag_r : peak_r;
  assign peak_pos_nxt = higher ? sum_pos_r : peak_pos_r;
  assign peak_sum_nxt = higher ? sum_r : peak_sum_r;

  always_ff @(posedge i_clk) begin
    if (peak_valid) begin
      peak_r     <= peak_nxt;
      peak_pos_r <= peak_pos_nxt;
      peak_sum_r <= peak_sum_nxt;
    end
  end

  // Leading edge: the first position, counted from half a period away from the
  // reference, whose sum reaches half the previous block's peak, taken G/2 later.
  // It sits at the peak for one path and at the first path of a long echo, whose
  // correlation is a plateau on which the peak wanders. Short guards keep the peak,
  // because their edge jitters by more than the position tolerance.
  logic [AVERAGE_W-1:0] edge_level_r;
  logic edge_ok_r;
  logic [PERIOD_W-1:0] edge_start_r;
  logic [PERIOD_W-1:0] edge_advance;
  logic [PERIOD_W:0] edge_offset;
  logic [PERIOD_W-1:0] edge_dist;
  logic [PERIOD_W:0] edge_shifted;
  logic [PERIOD_W-1:0] edge_pos;
  logic edge_hit;
  logic edge_better;
  logic edge_found_r;
  logic [PERIOD_W-1:0] edge_dist_r;
  logic [PERIOD_W-1:0] edge_pos_r;
  logic edge_found_nxt;
  logic [PERIOD_W-1:0] edge_pos_nxt;
  logic [PERIOD_W-1:0] block_pos;

  assign edge_advance = (PERIOD_W'(1'b1) << o_g_log2) >> 1;
  assign edge_offset = {1'b0, sum_pos_r} - {1'b0, edge_start_r};
  assign edge_dist = edge_offset[PERIOD_W] ? PERIOD_W'(edge_offset + {1'b0, period_r}) :
      PERIOD_W'(edge_offset);
  assign edge_shifted = {1'b0, sum_pos_r} + {1'b0, edge_advance};
  assign edge_pos = (edge_shifted >= {1'b0, period_r}) ? PERIOD_W'(edge_shifted - {1'b0, period_r}) :
      PERIOD_W'(edge_shifted);
  assign edge_hit = edge_ok_r && (o_g_log2 >= 4'(unsigned'(EDGE_G_LOG2_MIN))) &&
      (sum_mag_r >= edge_level_r);
  assign edge_better = edge_hit && ((sum_pos_r == '0) || !edge_found_r || edge_dist < edge_dist_r);
  assign edge_found_nxt = edge_better || (edge_found_r && (sum_pos_r != '0));
  assign edge_pos_nxt = edge_better ? edge_pos : edge_pos_r;
  assign block_pos = edge_found_nxt ? edge_pos_nxt : peak_pos_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edge_found_r <= 1'b0;
    end else if (peak_valid) begin
      edge_found_r <= edge_found_nxt;
    end
  end

  // the level comes from a passing block of the same hypothesis
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_restart) begin
      edge_ok_r <= 1'b0;
    end else if (end_b_r && pass_b_r) begin
      edge_ok_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (peak_valid && edge_better) begin
      edge_dist_r <= edge_dist;
      edge_pos_r  <= edge_pos;
    end
    if (peak_valid && sum_end_r) edge_level_r <= peak_nxt >> 1;
    edge_start_r <= (reference_r >= (period_r >> 1)) ? reference_r - (period_r >> 1) :
        reference_r + (period_r - (period_r >> 1));
  end

  // stage a, block pass and position difference
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_a_r <= 1'b0;
    end else begin
      end_a_r <= peak_valid && sum_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (peak_valid && sum_end_r) begin
      pass_a_r <= (COMPARE_W'(peak_nxt) >= (COMPARE_W'(threshold_r) << block_log2_r));
      diff_a_r <= $signed((PERIOD_W + 2)'(block_pos) - (PERIOD_W + 2)'(reference_r));
      pos_a_r  <= block_pos;
    end
  end

  // stage b, cyclic distance
  assign diff_low  = diff_a_r - $signed((PERIOD_W + 2)'(period_r));
  assign diff_high = diff_a_r + $signed((PERIOD_W + 2)'(period_r));
  function automatic logic in_tolerance(input logic signed [PERIOD_W+1:0] value,
                                        input logic [PERIOD_W-1:0] limit);
    logic signed [PERIOD_W+1:0] bound;
    bound = $signed({2'b00, limit});
    return (value <= bound) && (value >= -bound);
  endfunction
  assign near = in_tolerance(
      diff_a_r, tolerance_r
  ) || in_tolerance(
      diff_low, tolerance_r
  ) || in_tolerance(
      diff_high, tolerance_r
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_b_r <= 1'b0;
    end else begin
      end_b_r <= end_a_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (end_a_r) begin
      pass_b_r <= pass_a_r;
      good_b_r <= pass_a_r && near;
      pos_b_r  <= pos_a_r;
      held_r   <= i_held;
    end
  end

  // stage c, failure score and decisions
  assign hysteresis = (i_hysteresis == '0) ? 4'd1 : i_hysteresis;
  assign score_limit = held_r ? (SCORE_W'(hysteresis) << SCORE_HELD_LOG2) :
      (SCORE_W'(hysteresis) << SCORE_LIMIT_LOG2);
  assign score_up = score_r + SCORE_W'(1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= SEARCH_WAIT;
      pc_r        <= '0;
      block_r     <= '0;
      score_r     <= '0;
      reference_r <= '0;
      o_restart   <= 1'b0;
      o_accept    <= 1'b0;
      o_lost      <= 1'b0;
      o_lock      <= 1'b0;
      o_timing    <= '0;
    end else begin
      o_restart <= 1'b0;
      o_accept  <= 1'b0;
      o_lost    <= 1'b0;
      if (evaluate) begin
        pc_r <= pc_next;
        if (period_end) begin
          block_r <= block_last ? '0 : block_r + BLOCK_W'(unsigned'(1));
        end
      end
      case (state_r)
        SEARCH_WAIT: begin
          if (i_valid && i_full) begin
            state_r <= SEARCH_RUN;
          end
        end
        SEARCH_RUN: begin
          if (end_b_r) begin
            if (!first_period_r && good_b_r) begin
              reference_r <= pos_b_r;
              if (confirm_r == CONFIRM_W'(unsigned'(CONFIRM_PERIODS - 1))) begin
                state_r <= SEARCH_LOCKED;
                o_lock <= 1'b1;
                o_accept <= 1'b1;
                score_r <= '0;
                o_timing <= (pos_b_r == period_r - PERIOD_W'(1'b1)) ? '0 : pos_b_r + PERIOD_W'(1'b1);
              end
            end else if (pass_b_r && first_period_r) begin
              reference_r <= pos_b_r;
            end else begin
              pc_r      <= '0;
              block_r   <= '0;
              o_restart <= 1'b1;
            end
          end
        end
        SEARCH_LOCKED: begin
          // the reference follows the peak, so a lasting jump of the paths fails one block
          if (end_b_r && pass_b_r) reference_r <= pos_b_r;
          if (end_b_r) begin
            if (good_b_r) begin
              if (score_r != '0) score_r <= score_r - SCORE_W'(1'b1);
            end else if (lose) begin
              state_r   <= SEARCH_RUN;
              o_lock    <= 1'b0;
              o_lost    <= 1'b1;
              pc_r      <= '0;
              block_r   <= '0;
              o_restart <= 1'b1;
            end else begin
              score_r <= score_up;
            end
          end
        end
        default: begin
          state_r <= SEARCH_WAIT;
        end
      endcase
    end
  end

  // per-sample position for the window generator
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sample_valid <= 1'b0;
    end else begin
      o_sample_valid <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      o_position <= pc_r;
    end
  end

  assign o_peak_sum = peak_sum_r;
  assign o_mode = hyp_mode(hyp_r[3:2]);
  assign o_gi = hyp_gi(hyp_r[1:0]);
  assign o_period = period_r;

  assign o_busy = sum_valid_r || fetch_r || fetched_r || end_a_r || end_b_r || o_restart
      || o_accept || o_lost || o_sample_valid || stale;

`ifndef SYNTHESIS
  a_position_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == SEARCH_LOCKED) |-> (pc_r < period_r));
  a_accept_locks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_accept |-> o_lock);
  a_average_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r != SEARCH_WAIT) |-> (int'(period_r) <= AVERAGE_DEPTH));
  a_fetch_before_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_r |-> !i_valid);
  a_score_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      score_r < SCORE_W'(unsigned'(15 << SCORE_HELD_LOG2)));
  a_loss_at_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lost |-> $past(end_b_r && !good_b_r && score_up >= score_limit));
  a_block_start_on_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_restart |-> (block_r == '0));
`endif

endmodule
