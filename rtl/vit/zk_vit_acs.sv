module zk_vit_acs
  import zk_pkg::*;
  import zk_vit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                       i_start,
    input  logic                       i_first,
    input  logic [VIT_SURV_ADDR_W-1:0] i_last_addr,
    output logic                       o_idle,

    // ring read, data one clock later
    output logic         o_llr_read,
    output zk_vit_step_t o_llr_step,
    input  zk_llr_pair_t i_llr_data,

    // decision words
    output logic                       o_surv_write,
    output logic [VIT_SURV_ADDR_W-1:0] o_surv_addr,
    output logic [     VIT_STATES-1:0] o_surv_data,

    output logic          o_done,
    output zk_vit_state_t o_best_state
);

  localparam int B = VIT_BUTTERFLIES;
  localparam int SLOTS = (VIT_STATES / 2) / B;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(SLOTS - 1);
  localparam zk_vit_step_t WARMUP = VIT_STEP_W'(VIT_WARMUP_STEPS);

  typedef enum logic [2:0] {
    ACS_IDLE,
    ACS_FETCH,
    ACS_LOAD,
    ACS_RUN,
    ACS_DRAIN,
    ACS_SCAN,
    ACS_DONE
  } acs_state_e;

  acs_state_e state_r;
  acs_state_e state_nxt;
  logic [SLOT_W-1:0] slot_r;
  zk_vit_step_t step_r;
  zk_vit_step_t last_step_r;
  logic read_bank_r;
  logic first_step_r;
  logic fetch_pending_r;
  zk_llr_pair_t llr_current_r;
  zk_llr_pair_t llr_next_r;
  logic step_end;

  // path metrics, two arrays in turn
  zk_vit_metric_t metric_r[2][VIT_STATES];

  // read stage
  logic acs_valid_r;
  logic [VIT_STATE_W-2:0] acs_base_r;
  logic acs_bank_r;
  logic acs_last_r;
  zk_vit_step_t acs_step_r;
  zk_vit_metric_t even_r[B];
  zk_vit_metric_t odd_r[B];
  zk_vit_bm_t match_r[B];
  zk_vit_bm_t flip_r[B];

  // decision word and best-state scan
  logic [VIT_STATES-1:0] decision_r;
  logic surv_write_r;
  logic [VIT_SURV_ADDR_W-1:0] surv_addr_r;
  logic final_bank_r;
  zk_vit_state_t scan_r;
  zk_vit_metric_t best_metric_r;
  zk_vit_state_t best_state_r;

  assign o_idle   = (state_r == ACS_IDLE);
  assign step_end = (state_r == ACS_RUN) && (slot_r == LAST_SLOT);

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ACS_IDLE:  if (i_start) state_nxt = ACS_FETCH;
      ACS_FETCH: state_nxt = ACS_LOAD;
      ACS_LOAD:  state_nxt = ACS_RUN;
      ACS_RUN:   if (step_end && (step_r == last_step_r)) state_nxt = ACS_DRAIN;
      ACS_DRAIN: state_nxt = ACS_SCAN;
      ACS_SCAN:  if (&scan_r) state_nxt = ACS_DONE;
      ACS_DONE:  state_nxt = ACS_IDLE;
      default:   state_nxt = ACS_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ACS_IDLE;
    end else if (state_nxt != state_r) begin
      state_r <= state_nxt;
    end
  end

  // step and slot sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r       <= '0;
      step_r       <= '0;
      last_step_r  <= '0;
      read_bank_r  <= 1'b0;
      first_step_r <= 1'b0;
    end else if (state_r == ACS_IDLE && i_start) begin
      slot_r       <= '0;
      step_r       <= i_first ? WARMUP : '0;
      last_step_r  <= WARMUP + i_last_addr;
      first_step_r <= 1'b1;
    end else if (state_r == ACS_RUN) begin
      slot_r <= step_end ? '0 : slot_r + 1'b1;
      if (step_end) begin
        step_r       <= step_r + 1'b1;
        read_bank_r  <= !read_bank_r;
        first_step_r <= 1'b0;
      end
    end
  end

  // next step's llr pair is fetched in slot 0
  assign o_llr_read = (state_r == ACS_FETCH)
      || ((state_r == ACS_RUN) && (slot_r == '0) && (step_r != last_step_r));
  assign o_llr_step = (state_r == ACS_FETCH) ? step_r : step_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_pending_r <= 1'b0;
    end else if (fetch_pending_r || o_llr_read) begin
      fetch_pending_r <= o_llr_read && (state_r == ACS_RUN);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ACS_LOAD) begin
      llr_current_r <= i_llr_data;
    end else if (step_end) begin
      llr_current_r <= llr_next_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_pending_r) begin
      llr_next_r <= i_llr_data;
    end
  end

  // branch metrics of the current step by encoder outputs {x, y}
  zk_vit_bm_t branch_metric[4];
  always_comb begin
    for (int outputs = 0; outputs < 4; outputs++) begin
      branch_metric[outputs] = VIT_BM_W'(bit_cost(llr_current_r.g1, outputs[1])) +
          VIT_BM_W'(bit_cost(llr_current_r.g2, outputs[0]));
    end
  end

  // read stage: butterfly j takes states 2j and 2j+1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acs_valid_r <= 1'b0;
    end else if (acs_valid_r || state_r == ACS_RUN) begin
      acs_valid_r <= (state_r == ACS_RUN);
    end
  end

  logic [VIT_STATE_W-1:0] even_state[B];
  logic [1:0] label[B];
  always_comb begin
    for (int k = 0; k < B; k++) begin
      even_state[k] = (VIT_STATE_W'(slot_r) << $clog2(2 * B)) | VIT_STATE_W'(unsigned'(2 * k));
      label[k] = {^({1'b0, even_state[k]} & VIT_G1), ^({1'b0, even_state[k]} & VIT_G2)};
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ACS_RUN) begin
      acs_base_r <= even_state[0][VIT_STATE_W-1:1];
      acs_bank_r <= !read_bank_r;
      acs_last_r <= (slot_r == LAST_SLOT);
      acs_step_r <= step_r;
      for (int k = 0; k < B; k++) begin
        even_r[k] <= first_step_r ? '0 : metric_r[read_bank_r][even_state[k]];
        odd_r[k]   <= first_step_r ? '0 : metric_r[read_bank_r][{even_state[k][VIT_STATE_W-1:1], 1'b1}];
        match_r[k] <= branch_metric[label[k]];
        flip_r[k] <= branch_metric[~label[k]];
      end
    end
  end

  // add-compare-select: state j from input 0, state j+32 from input 1
  zk_vit_metric_t low_metric[B];
  zk_vit_metric_t high_metric[B];
  logic low_decision[B];
  logic high_decision[B];
  logic [VIT_STATE_W-2:0] low_state[B];
  always_comb begin
    for (int k = 0; k < B; k++) begin
      zk_vit_metric_t low_even;
      zk_vit_metric_t low_odd;
      zk_vit_metric_t high_even;
      zk_vit_metric_t high_odd;
      low_even = even_r[k] + VIT_METRIC_W'(match_r[k]);
      low_odd = odd_r[k] + VIT_METRIC_W'(flip_r[k]);
      high_even = even_r[k] + VIT_METRIC_W'(flip_r[k]);
      high_odd = odd_r[k] + VIT_METRIC_W'(match_r[k]);
      low_decision[k] = metric_less(low_odd, low_even);
      high_decision[k] = metric_less(high_odd, high_even);
      low_metric[k] = low_decision[k] ? low_odd : low_even;
      high_metric[k] = high_decision[k] ? high_odd : high_even;
      low_state[k] = acs_base_r | (VIT_STATE_W - 1)'(unsigned'(k));
    end
  end

  always_ff @(posedge i_clk) begin
    if (acs_valid_r) begin
      for (int k = 0; k < B; k++) begin
        metric_r[acs_bank_r][{1'b0, low_state[k]}] <= low_metric[k];
        metric_r[acs_bank_r][{1'b1, low_state[k]}] <= high_metric[k];
        decision_r[{1'b0, low_state[k]}] <= low_decision[k];
        decision_r[{1'b1, low_state[k]}] <= high_decision[k];
      end
    end
  end

  // one survivor word per step past the warm-up
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      surv_write_r <= 1'b0;
    end else if (surv_write_r || acs_valid_r) begin
      surv_write_r <= acs_valid_r && acs_last_r && (acs_step_r >= WARMUP);
    end
  end

  always_ff @(posedge i_clk) begin
    if (acs_valid_r && acs_last_r) begin
      surv_addr_r  <= VIT_SURV_ADDR_W'(acs_step_r - WARMUP);
      final_bank_r <= acs_bank_r;
    end
  end

  assign o_surv_write = surv_write_r;
  assign o_surv_addr  = surv_addr_r;
  assign o_surv_data  = decision_r;

  // best final state, lowest index on a tie
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_r <= '0;
    end else if (state_r == ACS_DRAIN || state_r == ACS_SCAN) begin
      scan_r <= (state_r == ACS_DRAIN) ? '0 : scan_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ACS_SCAN) begin
      if (scan_r == '0 || metric_less(metric_r[final_bank_r][scan_r], best_metric_r)) begin
        best_metric_r <= metric_r[final_bank_r][scan_r];
        best_state_r  <= scan_r;
      end
    end
  end

  assign o_done = (state_r == ACS_DONE);
  assign o_best_state = best_state_r;

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle);
  a_fetch_lands_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_pending_r |-> !step_end);
  a_scan_after_last_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == ACS_SCAN) |-> !acs_valid_r);

  // path metrics are read only after the running block wrote them
  logic [1:0] metric_fresh_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r == ACS_IDLE && i_start)) begin
      metric_fresh_r <= '0;
    end else if (acs_valid_r) begin
      metric_fresh_r[acs_bank_r] <= 1'b1;
    end
  end

  a_metric_own_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ACS_RUN && !first_step_r) |-> metric_fresh_r[read_bank_r]);
  a_scan_own_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ACS_SCAN) |-> metric_fresh_r[final_bank_r]);
`endif

endmodule
