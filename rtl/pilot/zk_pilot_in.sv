module zk_pilot_in
  import zk_pkg::*;
  import zk_pilot_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_clear,
    input  logic                          i_clear_metric,
    input  logic                          i_metric_en,
    input  logic                          i_prev_ok,
    input  logic                          i_valid,
    input  zk_cplx_t                      i_data,
    input  logic        [BANK_ADDR_W-1:0] i_addr,
    input  logic                          i_upper,
    input  logic                          i_sp_slot,
    input  logic        [            1:0] i_sp_index,
    input  logic signed [       FD_W-1:0] i_w_re,
    input  logic signed [       FD_W-1:0] i_w_im,
    input  logic                          i_flag_valid,
    input  logic                          i_flag_union,
    input  logic                          i_flag_fixed,
    input  logic                          i_flag_est,
    input  logic                          i_flag_sp,
    input  logic                          i_flag_sp_unknown,
    output logic                          o_step,
    output logic                          o_bank_we,
    output logic        [BANK_ADDR_W-1:0] o_bank_addr,
    output zk_cplx_t                      o_bank_wdata,
    input  zk_cplx_t                      i_bank_rdata,
    output logic                          o_busy,
    output logic signed [      ACC_W-1:0] o_metric         [CANDIDATES],
    output logic signed [      ACC_W-1:0] o_metric_cross   [CANDIDATES],
    output logic signed [      ACC_W-1:0] o_low_re,
    output logic signed [      ACC_W-1:0] o_low_im,
    output logic signed [      ACC_W-1:0] o_high_re,
    output logic signed [      ACC_W-1:0] o_high_im,
    output logic        [      ACC_W-1:0] o_power          [         4],
    output logic        [ SP_COUNT_W-1:0] o_count          [         4],
    output logic                          o_unknown
);

  localparam int STAGES = 13;
  localparam int MUL_W = 2 * FD_W;

  logic [STAGES-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_valid || (valid_r != '0)) begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  assign o_busy = (valid_r != '0);
  assign o_step = valid_r[10];

  // carrier side information through the pipe
  logic [BANK_ADDR_W-1:0] addr_r[7];
  logic upper_r[13];
  logic sp_slot_r[13];
  logic [1:0] sp_index_r[13];

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      addr_r[0] <= i_addr;
      upper_r[0] <= i_upper;
      sp_slot_r[0] <= i_sp_slot;
      sp_index_r[0] <= i_sp_index;
    end
    for (int stage = 1; stage < 13; stage++) begin
      if (valid_r[stage-1]) begin
        upper_r[stage] <= upper_r[stage-1];
        sp_slot_r[stage] <= sp_slot_r[stage-1];
        sp_index_r[stage] <= sp_index_r[stage-1];
        if (stage < 7) begin
          addr_r[stage] <= addr_r[stage-1];
        end
      end
    end
  end

  // ramp derotation
  zk_cplx_t z_r[4];
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      z_r[0] <= i_data;
    end
    for (int stage = 1; stage < 4; stage++) begin
      if (valid_r[stage-1]) begin
        z_r[stage] <= z_r[stage-1];
      end
    end
  end

  logic signed [MUL_W-1:0] ramp_rr_r;
  logic signed [MUL_W-1:0] ramp_ii_r;
  logic signed [MUL_W-1:0] ramp_ri_r;
  logic signed [MUL_W-1:0] ramp_ir_r;
  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      ramp_rr_r <= z_r[3].re * i_w_re;
      ramp_ii_r <= z_r[3].im * i_w_im;
      ramp_ri_r <= z_r[3].re * i_w_im;
      ramp_ir_r <= z_r[3].im * i_w_re;
    end
  end

  logic signed [PROD_W-1:0] ramp_re_r;
  logic signed [PROD_W-1:0] ramp_im_r;
  always_ff @(posedge i_clk) begin
    if (valid_r[4]) begin
      ramp_re_r <= PROD_W'(ramp_rr_r) - PROD_W'(ramp_ii_r);
      ramp_im_r <= PROD_W'(ramp_ri_r) + PROD_W'(ramp_ir_r);
    end
  end

  function automatic logic signed [FD_W-1:0] round_sat(input logic signed [PROD_W-1:0] value);
    logic signed [PROD_W-1:0] shifted;
    logic signed [  FD_W-1:0] result;
    shifted = (value + PROD_W'(8192)) >>> 14;
    if (shifted > PROD_W'(32767)) begin
      result = 16'sd32767;
    end else if (shifted < -PROD_W'(32768)) begin
      result = -16'sd32768;
    end else begin
      result = FD_W'(shifted);
    end
    return result;
  endfunction

  zk_cplx_t y_r[3];
  always_ff @(posedge i_clk) begin
    if (valid_r[5]) begin
      y_r[0].re <= round_sat(ramp_re_r);
      y_r[0].im <= round_sat(ramp_im_r);
    end
    for (int stage = 1; stage < 3; stage++) begin
      if (valid_r[stage+5]) begin
        y_r[stage] <= y_r[stage-1];
      end
    end
  end

  // bank write and previous-symbol read
  assign o_bank_we = valid_r[6];
  assign o_bank_addr = addr_r[6];
  assign o_bank_wdata = y_r[0];

  zk_cplx_t x_r;
  always_ff @(posedge i_clk) begin
    if (valid_r[7]) begin
      x_r <= i_bank_rdata;
    end
  end

  // power at the SP candidates, delayed to meet its SP flag at stage 12
  localparam int POWER_W = MUL_W - 12;

  logic [MUL_W-1:0] power_re_r;
  logic [MUL_W-1:0] power_im_r;
  logic [POWER_W-1:0] power_r[3];
  always_ff @(posedge i_clk) begin
    if (valid_r[8]) begin
      power_re_r <= unsigned'(MUL_W'(y_r[2].re) * MUL_W'(y_r[2].re));
      power_im_r <= unsigned'(MUL_W'(y_r[2].im) * MUL_W'(y_r[2].im));
    end
    if (valid_r[9]) begin
      power_r[0] <= POWER_W'((power_re_r + power_im_r) >> 12);
    end
    if (valid_r[10]) begin
      power_r[1] <= power_r[0];
    end
    if (valid_r[11]) begin
      power_r[2] <= power_r[1];
    end
  end

  // symbol-to-symbol product
  logic signed [MUL_W-1:0] prod_rr_r;
  logic signed [MUL_W-1:0] prod_ii_r;
  logic signed [MUL_W-1:0] prod_ir_r;
  logic signed [MUL_W-1:0] prod_ri_r;
  always_ff @(posedge i_clk) begin
    if (valid_r[8]) begin
      prod_rr_r <= y_r[2].re * x_r.re;
      prod_ii_r <= y_r[2].im * x_r.im;
      prod_ir_r <= y_r[2].im * x_r.re;
      prod_ri_r <= y_r[2].re * x_r.im;
    end
  end

  logic signed [PROD_W-1:0] p_re_r;
  logic signed [PROD_W-1:0] p_im_r;
  always_ff @(posedge i_clk) begin
    if (valid_r[9]) begin
      p_re_r <= PROD_W'(prod_rr_r) + PROD_W'(prod_ii_r);
      p_im_r <= PROD_W'(prod_ir_r) - PROD_W'(prod_ri_r);
    end
  end

  logic signed [Q_W-1:0] q_re;
  logic signed [Q_W-1:0] q_im;
  assign q_re = Q_W'(p_re_r >>> 16);
  assign q_im = Q_W'(p_im_r >>> 16);

  logic signed [Q_W-1:0] abs_re_r;
  logic signed [Q_W-1:0] abs_im_r;
  logic signed [Q_W-1:0] sq_re_r;
  logic signed [Q_W-1:0] sq_im_r;
  logic same_sign_r;
  always_ff @(posedge i_clk) begin
    if (valid_r[10]) begin
      abs_re_r <= q_re[Q_W-1] ? -q_re : q_re;
      abs_im_r <= q_im[Q_W-1] ? -q_im : q_im;
      sq_re_r <= q_re[Q_W-1] ? -q_re : q_re;
      sq_im_r <= q_re[Q_W-1] ? -q_im : q_im;
      same_sign_r <= (q_re[Q_W-1] == q_im[Q_W-1]);
    end
  end

  // axis and cross terms of the offset metric
  logic signed [Q_W-1:0] abs_min;
  assign abs_min = (abs_re_r < abs_im_r) ? abs_re_r : abs_im_r;

  logic signed [Q_W-1:0] m_r;
  logic signed [Q_W-1:0] cross_r;
  logic signed [Q_W-1:0] sq_re_rr;
  logic signed [Q_W-1:0] sq_im_rr;
  always_ff @(posedge i_clk) begin
    if (valid_r[11]) begin
      m_r <= abs_re_r - abs_im_r;
      cross_r <= same_sign_r ? abs_min : -abs_min;
      sq_re_rr <= sq_re_r;
      sq_im_rr <= sq_im_r;
    end
  end

  // pilot flags from c - 32 to c + 32, newest at the top
  logic union_r[CANDIDATES];
  logic fixed_r[CANDIDATES];
  logic est_r  [CANDIDATES];
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < CANDIDATES; slot++) begin
      if (i_clear) begin
        union_r[slot] <= 1'b0;
        fixed_r[slot] <= 1'b0;
        est_r[slot]   <= 1'b0;
      end else if (i_flag_valid) begin
        if (slot == CANDIDATES - 1) begin
          union_r[slot] <= i_flag_union;
          fixed_r[slot] <= i_flag_fixed;
          est_r[slot]   <= i_flag_est;
        end else begin
          union_r[slot] <= union_r[(slot+1)%CANDIDATES];
          fixed_r[slot] <= fixed_r[(slot+1)%CANDIDATES];
          est_r[slot]   <= est_r[(slot+1)%CANDIDATES];
        end
      end
    end
  end

  // SP flags from c to c + 32, and whether the segment's layout is unknown
  logic sp_r[OFFSET_MAX+1];
  logic sp_unknown_r[OFFSET_MAX+1];
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot <= OFFSET_MAX; slot++) begin
      if (i_clear) begin
        sp_r[slot] <= 1'b0;
        sp_unknown_r[slot] <= 1'b0;
      end else if (i_flag_valid) begin
        sp_r[slot] <= (slot == OFFSET_MAX) ? i_flag_sp : sp_r[(slot+1)%(OFFSET_MAX+1)];
        sp_unknown_r[slot] <= (slot == OFFSET_MAX) ? i_flag_sp_unknown :
            sp_unknown_r[(slot+1)%(OFFSET_MAX+1)];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < 4; slot++) begin
      if (i_clear) begin
        o_power[slot] <= '0;
        o_count[slot] <= '0;
      end else if (valid_r[12] && sp_slot_r[12] && sp_r[0] &&
                   (sp_index_r[12] == 2'(unsigned'(slot)))) begin
        o_power[slot] <= o_power[slot] + ACC_W'(power_r[2]);
        o_count[slot] <= o_count[slot] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      o_unknown <= 1'b0;
    end else if (valid_r[12] && sp_slot_r[12] && sp_r[0] && sp_unknown_r[0]) begin
      o_unknown <= 1'b1;
    end
  end

  // offset metric, drift and slope
  logic accumulate;
  assign accumulate = valid_r[12] && i_prev_ok;

  // Positions that hold a pilot in both layouts count four times. With a
  // coherent layout they are the only pilots of the union, and the data
  // carriers at the other positions would otherwise bury them in a pruned range.
  localparam int TERM_W = Q_W + 2;

  logic signed [TERM_W-1:0] m_four;
  logic signed [TERM_W-1:0] cross_four;
  assign m_four = $signed({m_r, 2'b00});
  assign cross_four = $signed({cross_r, 2'b00});

  for (genvar cand = 0; cand < CANDIDATES; cand++) begin : g_metric
    logic signed [TERM_W-1:0] axis_term;
    logic signed [TERM_W-1:0] cross_term;
    assign axis_term  = fixed_r[CANDIDATES-1-cand] ? m_four : TERM_W'(m_r);
    assign cross_term = fixed_r[CANDIDATES-1-cand] ? cross_four : TERM_W'(cross_r);

    always_ff @(posedge i_clk) begin
      if (i_clear_metric) begin
        o_metric[cand] <= '0;
        o_metric_cross[cand] <= '0;
      end else if (accumulate && i_metric_en && union_r[CANDIDATES-1-cand]) begin
        o_metric[cand] <= o_metric[cand] + ACC_W'(axis_term);
        o_metric_cross[cand] <= o_metric_cross[cand] + ACC_W'(cross_term);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      o_low_re  <= '0;
      o_low_im  <= '0;
      o_high_re <= '0;
      o_high_im <= '0;
    end else if (accumulate && est_r[OFFSET_MAX]) begin
      if (upper_r[12]) begin
        o_high_re <= o_high_re + ACC_W'(sq_re_rr);
        o_high_im <= o_high_im + ACC_W'(sq_im_rr);
      end else begin
        o_low_re <= o_low_re + ACC_W'(sq_re_rr);
        o_low_im <= o_low_im + ACC_W'(sq_im_rr);
      end
    end
  end

`ifndef SYNTHESIS
  a_no_clear_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> (valid_r == '0));
  a_sp_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (valid_r[12] && sp_slot_r[12] && sp_r[0]) |-> (o_count[sp_index_r[12]] != '1));
`endif

endmodule
