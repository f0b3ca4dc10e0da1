module zk_pilot_walk
  import zk_pkg::*;
  import zk_pilot_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_start,
    input  zk_mode_e                         i_mode,
    input  logic signed     [ CARRIER_W+1:0] i_x,
    input  logic                             i_step,
    output logic                             o_ready,
    output logic                             o_pos_rd,
    output logic            [POS_ADDR_W-1:0] o_pos_addr,
    output logic                             o_ref_rd,
    output logic            [REF_ADDR_W-1:0] o_ref_addr,
    input  logic            [          31:0] i_pos_coh,
    input  logic            [          31:0] i_pos_dif,
    input  logic            [          31:0] i_ref,
    output logic                             o_valid,
    output zk_pilot_class_t                  o_class
);

  localparam int X_W = CARRIER_W + 2;
  localparam logic [3:0] SEEK_LAST = 4'd9;

  typedef enum logic [2:0] {
    W_IDLE,
    W_SEEK,
    W_PRIME_CUR,
    W_PRIME_NEXT,
    W_PRIME_DONE,
    W_RUN
  } walk_state_e;

  walk_state_e state_r;
  walk_state_e state_nxt;
  zk_mode_e mode_r;
  logic [3:0] seek_r;
  logic signed [X_W-1:0] x_r;
  logic [CARRIER_W-1:0] rem_r;
  logic [3:0] pos_r;
  logic [8:0] k_r;
  logic [3:0] k12_r;
  logic [31:0] cur_coh_r;
  logic [31:0] cur_dif_r;
  logic [31:0] cur_ref_r;
  logic [31:0] nxt_coh_r;
  logic [31:0] nxt_dif_r;
  logic [31:0] nxt_ref_r;
  logic pos_pending_r;
  logic ref_pending_r;
  logic pos_to_cur_r;

  logic [9:0] seg_len;
  logic [CARRIER_W-1:0] band_last;
  logic [4:0] entries;

  assign seg_len   = seg_carriers(mode_r);
  assign band_last = 13'd13 * CARRIER_W'(seg_len);
  assign entries   = pos_entries(mode_r);

  // seek divisors
  logic [CARRIER_W-1:0] seek_div;
  logic [3:0] seek_pos_add;
  always_comb begin
    seek_div = '0;
    seek_pos_add = '0;
    if (seek_r < 4'd4) begin
      seek_div = CARRIER_W'(seg_len) << (4'd3 - seek_r);
      seek_pos_add = 4'd1 << (4'd3 - seek_r);
    end else begin
      seek_div = 13'd12 << (4'd9 - seek_r);
    end
  end

  // position after one step
  logic in_band;
  logic at_end;
  logic [3:0] pos_next;
  logic [8:0] k_next;
  logic [3:0] k12_next;
  logic signed [X_W-1:0] x_next;
  always_comb begin
    in_band  = !x_r[X_W-1] && (x_r <= $signed({2'b00, band_last}));
    at_end   = !x_r[X_W-1] && (x_r >= $signed({2'b00, band_last}));
    x_next   = x_r + X_W'(1);
    pos_next = pos_r;
    k_next   = k_r;
    k12_next = k12_r;
    if (in_band && !at_end) begin
      k_next   = k_r + 9'd1;
      k12_next = (k12_r == 4'd11) ? 4'd0 : k12_r + 4'd1;
      if (k_r == seg_len[8:0] - 9'd1) begin
        pos_next = pos_r + 4'd1;
        k_next   = '0;
        k12_next = '0;
      end
    end
  end

  // group crossings
  logic step_run;
  logic pos_cross;
  logic ref_cross;
  assign step_run  = (state_r == W_RUN) && i_step;
  assign pos_cross = step_run && in_band && !at_end && (k_next[3:0] == 4'd0);
  assign ref_cross = step_run && in_band && !at_end && (x_next[4:0] == 5'd0);

  // group after (pos, entry)
  logic [3:0] ahead_pos;
  logic [4:0] ahead_entry;
  logic [3:0] base_pos;
  logic [4:0] base_entry;
  always_comb begin
    if (state_r == W_RUN) begin
      base_pos   = pos_next;
      base_entry = k_next[8:4];
    end else begin
      base_pos   = pos_r;
      base_entry = k_r[8:4];
    end
    if (base_entry + 5'd1 < entries) begin
      ahead_pos   = base_pos;
      ahead_entry = base_entry + 5'd1;
    end else begin
      ahead_pos   = base_pos + 4'd1;
      ahead_entry = '0;
    end
  end

  // table reads
  // only the word bits address the reference RAM
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [X_W-1:0] x_base;
  /* verilator lint_on UNUSEDSIGNAL */
  assign x_base = (state_r == W_RUN) ? x_next : (x_r[X_W-1] ? 15'sd0 : x_r);
  always_comb begin
    o_pos_rd   = 1'b0;
    o_pos_addr = pos_addr(mode_r, segment_at(ahead_pos), ahead_entry);
    o_ref_rd   = 1'b0;
    o_ref_addr = {mode_r, x_base[12:5]} + 10'd1;
    case (state_r)
      W_PRIME_CUR: begin
        o_pos_rd   = (pos_r < 4'd13);
        o_pos_addr = pos_addr(mode_r, segment_at(pos_r), k_r[8:4]);
        o_ref_rd   = 1'b1;
        o_ref_addr = {mode_r, x_base[12:5]};
      end
      W_PRIME_NEXT: begin
        o_pos_rd = (ahead_pos < 4'd13);
        o_ref_rd = 1'b1;
      end
      W_RUN: begin
        o_pos_rd = pos_cross && (ahead_pos < 4'd13);
        o_ref_rd = ref_cross;
      end
      W_IDLE, W_SEEK, W_PRIME_DONE: ;
      default: ;
    endcase
    // the state is undefined until the first reset clock
    if (!i_rst_n) begin
      o_pos_rd = 1'b0;
      o_ref_rd = 1'b0;
    end
  end

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      W_SEEK:        if (seek_r == SEEK_LAST) state_nxt = W_PRIME_CUR;
      W_PRIME_CUR:   state_nxt = W_PRIME_NEXT;
      W_PRIME_NEXT:  state_nxt = W_PRIME_DONE;
      W_PRIME_DONE:  state_nxt = W_RUN;
      W_IDLE, W_RUN: ;
      default:       ;
    endcase
    if (i_start) begin
      state_nxt = W_SEEK;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= W_IDLE;
      seek_r <= '0;
      pos_pending_r <= 1'b0;
      ref_pending_r <= 1'b0;
      pos_to_cur_r <= 1'b0;
      o_valid <= 1'b0;
    end else begin
      state_r <= state_nxt;
      seek_r <= (state_r == W_SEEK && !i_start) ? seek_r + 4'd1 : '0;
      pos_pending_r <= o_pos_rd;
      ref_pending_r <= o_ref_rd;
      pos_to_cur_r <= (state_r == W_PRIME_CUR);
      o_valid <= step_run;
    end
  end

  // seek and walk
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      mode_r <= i_mode;
      x_r    <= i_x;
      rem_r  <= i_x[X_W-1] ? '0 : unsigned'(CARRIER_W'(i_x));
      pos_r  <= '0;
      k_r    <= '0;
      k12_r  <= '0;
    end else if (state_r == W_SEEK) begin
      if (rem_r >= seek_div) begin
        rem_r <= rem_r - seek_div;
        pos_r <= pos_r + seek_pos_add;
      end
      if (seek_r == 4'd3) begin
        k_r <= (rem_r >= seek_div) ? 9'(rem_r - seek_div) : 9'(rem_r);
      end
      if (seek_r == SEEK_LAST) begin
        k12_r <= (rem_r >= seek_div) ? 4'(rem_r - seek_div) : 4'(rem_r);
      end
    end else if (step_run) begin
      x_r   <= x_next;
      pos_r <= pos_next;
      k_r   <= k_next;
      k12_r <= k12_next;
    end
  end

  // group words
  always_ff @(posedge i_clk) begin
    if (pos_pending_r) begin
      if (pos_to_cur_r) begin
        cur_coh_r <= i_pos_coh;
        cur_dif_r <= i_pos_dif;
      end else begin
        nxt_coh_r <= i_pos_coh;
        nxt_dif_r <= i_pos_dif;
      end
    end else if (pos_cross) begin
      cur_coh_r <= nxt_coh_r;
      cur_dif_r <= nxt_dif_r;
    end
    if (ref_pending_r) begin
      if (pos_to_cur_r) begin
        cur_ref_r <= i_ref;
      end else begin
        nxt_ref_r <= i_ref;
      end
    end else if (ref_cross) begin
      cur_ref_r <= nxt_ref_r;
    end
  end

  // class of the current position
  always_ff @(posedge i_clk) begin
    if (step_run) begin
      o_class.inband    <= in_band;
      o_class.band_edge <= in_band && at_end;
      o_class.segment   <= segment_at(pos_r);
      o_class.code_coh  <= (in_band && !at_end) ? cur_coh_r[2*k_r[3:0]+:2] : CODE_NONE;
      o_class.code_dif  <= (in_band && !at_end) ? cur_dif_r[2*k_r[3:0]+:2] : CODE_NONE;
      o_class.k12       <= k12_r;
      o_class.wi        <= in_band && cur_ref_r[x_r[4:0]];
    end
  end

  assign o_ready = (state_r == W_RUN);

`ifndef SYNTHESIS
  // a group lasts at least two steps, so its successor is fetched in time
  a_no_cross_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pos_pending_r |-> !pos_cross);
  a_no_ref_cross_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_pending_r |-> !ref_cross);
  a_step_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step |-> (state_r == W_RUN));
`endif

endmodule
