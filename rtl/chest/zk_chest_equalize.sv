module zk_chest_equalize
  import zk_pkg::*;
  import zk_chest_pkg::*;
  import zk_chest_rom_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // tokens come at least STEP_CLOCKS clocks apart, and the window and filter choice of a
    // token are held from its i_valid for that many clocks
    input logic                            i_valid,
    input zk_chest_t_t                     i_columns    [TAPS],
    input logic           [   SHIFT_W-1:0] i_tap_shift,
    input logic           [           1:0] i_tap_variant,
    input logic           [           1:0] i_tap_phase,
    input zk_chest_y_t                     i_y,
    input zk_chest_meta_t                  i_meta,
    // loaded by a symbol's first token at stage 16, well after the load of i_csi_base, while
    // the next symbol's first token comes at least 18 steps later
    input logic signed    [CSI_BASE_W-1:0] i_csi_base,

    output logic           o_valid,
    output zk_cell_t       o_cell,
    output zk_chest_meta_t o_meta
);

  localparam int STAGES = 25;
  localparam int BANKS = 4;
  localparam int TAP_INDEX_W = $clog2(TAPS);
  localparam int ROW_W = $clog2(FILTER_ROWS);
  localparam int PROD_W = T_W + TAP_W;
  localparam int SUM_PROD_W = PROD_W + 2;
  localparam int ACC_W = PROD_W + 4;
  localparam int EQ_A_W = RECIP_W + 1;
  localparam int EQ_B_W = H_W + 1;
  localparam int EQ_PROD_W = EQ_A_W + EQ_B_W - 1;
  localparam int PART_W = Z_W + 9;
  localparam int PZ_W = Z_W + 17;
  localparam int H_SHIFT = 14;
  localparam logic signed [TAP_W-1:0] CENTRE_TAP = TAP_W'(4096);
  // n + 7 reaches 36, so the output shift amounts are one bit wider than n
  localparam int OUT_SHIFT_W = LZ_W + 1;
  localparam int CELL_MAX = 127;

  // stage s holds the token s clocks after its i_valid, stage 0 being that clock
  logic [STAGES-1:0] valid_r;
  logic [  STAGES:0] stage;
  assign stage = {valid_r, i_valid};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= stage[STAGES-1:0];
    end
  end

  // A token stays STEP_CLOCKS stages in each bank, so a register written in stage s is read
  // up to stage s + STEP_CLOCKS before the next token writes it.
  zk_chest_meta_t meta_r[BANKS];
  zk_chest_y_t y_r[BANKS-1];

  always_ff @(posedge i_clk) begin
    if (stage[0]) begin
      meta_r[0] <= i_meta;
      y_r[0] <= i_y;
    end
    for (int bank = 1; bank < BANKS; bank++) begin
      if (stage[bank*STEP_CLOCKS]) meta_r[bank] <= meta_r[bank-1];
    end
    for (int bank = 1; bank < BANKS - 1; bank++) begin
      if (stage[bank*STEP_CLOCKS]) y_r[bank] <= y_r[bank-1];
    end
  end

  // filter, one complex tap per clock: fetch in stages 0 to 7, products in 1 to 8 and the
  // accumulation in 2 to 9, which starts from the rounding half of H. Three products give
  // the complex one, G.re T.im + G.im T.re being (G.re + G.im)(T.re + T.im) - rr - ii.
  logic fetch;
  logic [TAP_INDEX_W-1:0] tap_index;
  always_comb begin
    fetch = 1'b0;
    tap_index = '0;
    for (int tap = 0; tap < TAPS; tap++) begin
      if (stage[tap]) begin
        fetch = 1'b1;
        tap_index = TAP_INDEX_W'(unsigned'(tap));
      end
    end
  end

  // Phase 0 is the tap 4096 at the centre for every shift. Phase 2 of variants 0 and 1 is
  // phase 1 in reverse tap order with G.im negated, so only the other rows are stored.
  logic mirror;
  logic [ROW_W-1:0] stored_row;
  logic [TAP_INDEX_W-1:0] stored_tap;
  zk_chest_tap_t stored;
  zk_chest_t_t fetch_column;
  zk_chest_tap_t fetch_tap;
  assign mirror = (i_tap_phase == 2'd2) && !i_tap_variant[1];
  assign stored_row = (i_tap_phase == 2'd2 && i_tap_variant[1]) ?
      ROW_W'(i_tap_variant) + 3'd2 : ROW_W'(i_tap_variant);
  assign stored_tap = mirror ? 3'd7 - tap_index : tap_index;
  assign stored = FILTER_TAPS[i_tap_shift][stored_row][stored_tap];
  assign fetch_column = i_columns[tap_index];

  always_comb begin
    fetch_tap = stored;
    if (i_tap_phase == 2'd0) begin
      fetch_tap = '0;
      if (tap_index == 3'd3) fetch_tap.re = CENTRE_TAP;
    end else if (mirror) begin
      fetch_tap.im = -stored.im;
    end
  end

  zk_chest_t_t column_r;
  zk_chest_tap_t tap_r;
  logic signed [T_W:0] column_sum_r;
  logic signed [TAP_W:0] tap_sum_r;
  always_ff @(posedge i_clk) begin
    if (fetch) begin
      column_r <= fetch_column;
      tap_r <= fetch_tap;
      column_sum_r <= (T_W + 1)'(fetch_column.re) + (T_W + 1)'(fetch_column.im);
      tap_sum_r <= (TAP_W + 1)'(fetch_tap.re) + (TAP_W + 1)'(fetch_tap.im);
    end
  end

  logic signed [PROD_W-1:0] prod_rr_r;
  logic signed [PROD_W-1:0] prod_ii_r;
  logic signed [SUM_PROD_W-1:0] prod_sum_r;
  always_ff @(posedge i_clk) begin
    if (|stage[TAPS:1]) begin
      prod_rr_r  <= PROD_W'(column_r.re) * PROD_W'(tap_r.re);
      prod_ii_r  <= PROD_W'(column_r.im) * PROD_W'(tap_r.im);
      prod_sum_r <= SUM_PROD_W'(column_sum_r) * SUM_PROD_W'(tap_sum_r);
    end
  end

  logic signed [ACC_W-1:0] acc_re_r;
  logic signed [ACC_W-1:0] acc_im_r;
  logic signed [ACC_W-1:0] acc_re_base;
  logic signed [ACC_W-1:0] acc_im_base;
  assign acc_re_base = stage[2] ? ACC_W'(1 << (H_SHIFT - 1)) : acc_re_r;
  assign acc_im_base = stage[2] ? ACC_W'(1 << (H_SHIFT - 1)) : acc_im_r;
  always_ff @(posedge i_clk) begin
    if (|stage[TAPS+1:2]) begin
      acc_re_r <= acc_re_base + ACC_W'(prod_rr_r) - ACC_W'(prod_ii_r);
      acc_im_r <= acc_im_base + ACC_W'(prod_sum_r) - ACC_W'(prod_rr_r) - ACC_W'(prod_ii_r);
    end
  end

  // stage 10: shift and saturate to the channel estimate
  function automatic logic signed [H_W-1:0] round_h(input logic signed [ACC_W-1:0] value);
    logic signed [ACC_W-1:0] shifted;
    shifted = value >>> H_SHIFT;
    if (shifted > ACC_W'((1 << (H_W - 1)) - 1)) return H_W'((1 << (H_W - 1)) - 1);
    if (shifted < -ACC_W'(1 << (H_W - 1))) return H_W'(-(1 << (H_W - 1)));
    return H_W'(shifted);
  endfunction

  zk_chest_h_t h_r;
  always_ff @(posedge i_clk) begin
    if (stage[10]) begin
      h_r.re <= round_h(acc_re_r);
      h_r.im <= round_h(acc_im_r);
    end
  end

  // |H|^2 and Y conj(H) on one multiplier in stages 11 to 16, and the scale in stage 17
  logic [RECIP_W-1:0] recip_r;
  logic [14:0] kq;
  logic signed [EQ_A_W-1:0] eq_a;
  logic signed [EQ_B_W-1:0] eq_b;
  always_comb begin
    eq_a = EQ_A_W'(h_r.re);
    eq_b = EQ_B_W'(h_r.re);
    if (stage[12]) begin
      eq_a = EQ_A_W'(h_r.im);
      eq_b = EQ_B_W'(h_r.im);
    end else if (stage[13]) begin
      eq_a = EQ_A_W'(y_r[1].re);
    end else if (stage[14]) begin
      eq_a = EQ_A_W'(y_r[1].im);
      eq_b = EQ_B_W'(h_r.im);
    end else if (stage[15]) begin
      eq_a = EQ_A_W'(y_r[1].im);
    end else if (stage[16]) begin
      eq_a = EQ_A_W'(y_r[1].re);
      eq_b = EQ_B_W'(h_r.im);
    end else if (stage[17]) begin
      eq_a = $signed({1'b0, recip_r});
      eq_b = $signed({1'b0, kq});
    end
  end

  logic signed [EQ_PROD_W-1:0] eq_prod_r;
  always_ff @(posedge i_clk) begin
    if (|stage[17:11]) eq_prod_r <= EQ_PROD_W'(eq_a) * EQ_PROD_W'(eq_b);
  end

  logic [U_W-1:0] u_r;
  logic signed [Z_W-1:0] z_re_r;
  logic signed [Z_W-1:0] z_im_r;
  always_ff @(posedge i_clk) begin
    if (stage[12]) u_r <= U_W'(unsigned'(eq_prod_r));
    if (stage[13]) u_r <= u_r + U_W'(unsigned'(eq_prod_r));
    if (stage[14]) z_re_r <= Z_W'(eq_prod_r);
    if (stage[15]) z_re_r <= z_re_r + Z_W'(eq_prod_r);
    if (stage[16]) z_im_r <= Z_W'(eq_prod_r);
    if (stage[17]) z_im_r <= z_im_r - Z_W'(eq_prod_r);
  end

  // leading one and mantissa index
  logic [LZ_W-1:0] n_r;
  logic zero_r;
  always_ff @(posedge i_clk) begin
    if (stage[14]) begin
      n_r <= msb_index(32'(u_r));
      zero_r <= (u_r == '0);
    end
  end

  logic [6:0] mantissa_r;
  // only the seven bits below the leading one are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [U_W-1:0] normalized;
  /* verilator lint_on UNUSEDSIGNAL */
  assign normalized = u_r << (LZ_W'(unsigned'(U_W - 1)) - n_r);
  always_ff @(posedge i_clk) begin
    if (stage[15]) mantissa_r <= normalized[U_W-2-:7];
  end

  always_ff @(posedge i_clk) begin
    if (stage[16]) recip_r <= RECIP[mantissa_r];
  end

  // CSI against the symbol's base
  logic signed [CSI_BASE_W-1:0] csi_base_r;
  logic signed [CSI_BASE_W:0] csi_level;
  logic [CELL_CSI_W-1:0] csi_r;
  assign csi_level = $signed(
      {1'b0, CSI_BASE_W'({n_r, mantissa_r[6:4]})}
  ) - (CSI_BASE_W + 1)'(csi_base_r);
  always_ff @(posedge i_clk) begin
    if (stage[16] && meta_r[1].first) csi_base_r <= i_csi_base;
    if (stage[17]) begin
      if (csi_level < (CSI_BASE_W + 1)'(4)) csi_r <= '0;
      else if (csi_level >= (CSI_BASE_W + 1)'(4 * 15)) csi_r <= CELL_CSI_W'(15);
      else csi_r <= CELL_CSI_W'(unsigned'(csi_level >>> 2));
    end
  end

  // constellation scale
  always_comb begin
    case (meta_r[2].modulation)
      MOD_16QAM: kq = KQ_16QAM;
      MOD_64QAM: kq = KQ_64QAM;
      MOD_DQPSK, MOD_QPSK, MOD_NONE: kq = KQ_QPSK;
      default: kq = KQ_QPSK;
    endcase
  end

  logic [15:0] scale16_r;
  logic [LZ_W-1:0] n_out_r;
  logic zero_out_r;
  always_ff @(posedge i_clk) begin
    if (stage[18]) begin
      scale16_r  <= 16'((unsigned'(eq_prod_r) + 32'h4000) >> 15);
      n_out_r    <= n_r;
      zero_out_r <= zero_r;
    end
  end

  // Z W on one 27 x 9 multiplier in stages 19 to 22, W split at bit 8: the low and high
  // part of Z.re, then of Z.im, each summed with the rounding half in the following stages
  logic signed [Z_W-1:0] out_z;
  logic [7:0] out_w;
  assign out_z = (stage[19] || stage[20]) ? z_re_r : z_im_r;
  assign out_w = (stage[19] || stage[21]) ? scale16_r[7:0] : scale16_r[15:8];

  logic signed [PART_W-1:0] out_prod_r;
  always_ff @(posedge i_clk) begin
    if (|stage[22:19]) out_prod_r <= PART_W'(out_z) * PART_W'($signed({1'b0, out_w}));
  end

  logic signed [PZ_W-1:0] rounded_r;
  logic signed [PZ_W-1:0] half;
  assign half = PZ_W'(1) <<< (OUT_SHIFT_W'(n_out_r) + OUT_SHIFT_W'(unsigned'(6)));
  always_ff @(posedge i_clk) begin
    if (stage[20] || stage[22]) rounded_r <= PZ_W'(out_prod_r) + half;
    if (stage[21] || stage[23]) rounded_r <= rounded_r + (PZ_W'(out_prod_r) <<< 8);
  end

  function automatic logic signed [CELL_IQ_W-1:0] sat_cell(input logic signed [PZ_W-1:0] value);
    if (value > PZ_W'(CELL_MAX)) return CELL_IQ_W'(CELL_MAX);
    if (value < -PZ_W'(CELL_MAX)) return CELL_IQ_W'(-CELL_MAX);
    return CELL_IQ_W'(value);
  endfunction

  logic signed [CELL_IQ_W-1:0] out_cell;
  logic signed [CELL_IQ_W-1:0] cell_i_r;
  assign out_cell = sat_cell(rounded_r >>> (OUT_SHIFT_W'(n_out_r) + OUT_SHIFT_W'(unsigned'(7))));
  always_ff @(posedge i_clk) begin
    if (stage[22]) cell_i_r <= out_cell;
  end

  // differential cells, rounded and shifted in stage 23 and saturated in stage 24
  localparam int DQ_WIDE_W = Y_W + 8;

  function automatic logic signed [DQ_WIDE_W-1:0] dq_scaled(input logic signed [Y_W-1:0] value,
                                                            input logic [5:0] shift);
    logic signed [DQ_WIDE_W-1:0] wide;
    logic signed [5:0] amount;
    wide   = DQ_WIDE_W'(value);
    amount = $signed(shift);
    // a shift of Y_W or more rounds every value to 0, the empty-segment shift of 31 among them
    if (amount >= 6'(Y_W)) return '0;
    if (amount > 0) return (wide + (DQ_WIDE_W'(1) <<< (amount - 6'sd1))) >>> amount;
    return wide <<< (-amount);
  endfunction

  function automatic logic signed [CELL_IQ_W-1:0] dq_cell(input logic signed [DQ_WIDE_W-1:0] value);
    if (value > DQ_WIDE_W'(CELL_MAX)) return CELL_IQ_W'(CELL_MAX);
    if (value < -DQ_WIDE_W'(CELL_MAX)) return CELL_IQ_W'(-CELL_MAX);
    return CELL_IQ_W'(value);
  endfunction

  logic signed [DQ_WIDE_W-1:0] dq_re_r;
  logic signed [DQ_WIDE_W-1:0] dq_im_r;
  always_ff @(posedge i_clk) begin
    if (stage[23] && !meta_r[2].coherent) begin
      dq_re_r <= dq_scaled(y_r[2].re, meta_r[2].dq_shift);
      dq_im_r <= dq_scaled(y_r[2].im, meta_r[2].dq_shift);
    end
  end

  zk_cell_t cell_r;
  always_ff @(posedge i_clk) begin
    if (stage[24]) begin
      if (!meta_r[2].coherent) begin
        cell_r.i   <= dq_cell(dq_re_r);
        cell_r.q   <= dq_cell(dq_im_r);
        cell_r.csi <= meta_r[2].erase ? '0 : CELL_CSI_W'(DQPSK_CSI);
      end else if (zero_out_r) begin
        cell_r <= '0;
      end else begin
        cell_r.i   <= cell_i_r;
        cell_r.q   <= out_cell;
        cell_r.csi <= meta_r[2].erase ? '0 : csi_r;
      end
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_cell  = cell_r;
  assign o_meta  = meta_r[BANKS-1];

`ifndef SYNTHESIS
  // the shared multipliers and the banks rely on the token spacing
  a_token_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> valid_r[STEP_CLOCKS-2:0] == '0);
`endif

endmodule
