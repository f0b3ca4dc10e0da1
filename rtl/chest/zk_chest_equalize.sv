module zk_chest_equalize
  import zk_pkg::*;
  import zk_chest_pkg::*;
  import zk_chest_rom_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic           i_valid,
    input zk_chest_t_t    i_columns[TAPS],
    input zk_chest_tap_t  i_taps   [TAPS],
    input zk_chest_y_t    i_y,
    input zk_chest_meta_t i_meta,
    // loaded by a symbol's first token at stage 9, which follows the load of i_csi_base by
    // ten clocks, while the next symbol's first token comes at least 18 steps later
    input logic signed [CSI_BASE_W-1:0] i_csi_base,

    output logic           o_valid,
    output zk_cell_t       o_cell,
    output zk_chest_meta_t o_meta
);

  localparam int STAGES = 16;
  localparam int PROD_W = T_W + TAP_W;
  localparam int ACC_W = PROD_W + 4;
  localparam int PZ_W = Z_W + 17;
  localparam int H_SHIFT = 14;
  // n + 7 reaches 36, so the output shift amounts are one bit wider than n
  localparam int OUT_SHIFT_W = LZ_W + 1;
  localparam int CELL_MAX = 127;

  logic valid_r[STAGES];
  zk_chest_meta_t meta_r[STAGES];
  zk_chest_y_t y_r[STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) valid_r[stage] <= 1'b0;
    end else begin
      valid_r[0] <= i_valid;
      for (int stage = 1; stage < STAGES; stage++) valid_r[stage] <= valid_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      meta_r[0] <= i_meta;
      y_r[0] <= i_y;
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (valid_r[stage-1]) begin
        meta_r[stage] <= meta_r[stage-1];
        y_r[stage] <= y_r[stage-1];
      end
    end
  end

  // tap products, four per complex tap
  logic signed [PROD_W-1:0] prod_rr_r[TAPS];
  logic signed [PROD_W-1:0] prod_ii_r[TAPS];
  logic signed [PROD_W-1:0] prod_ir_r[TAPS];
  logic signed [PROD_W-1:0] prod_ri_r[TAPS];
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        prod_rr_r[tap] <= PROD_W'(i_columns[tap].re) * PROD_W'(i_taps[tap].re);
        prod_ii_r[tap] <= PROD_W'(i_columns[tap].im) * PROD_W'(i_taps[tap].im);
        prod_ir_r[tap] <= PROD_W'(i_columns[tap].im) * PROD_W'(i_taps[tap].re);
        prod_ri_r[tap] <= PROD_W'(i_columns[tap].re) * PROD_W'(i_taps[tap].im);
      end
    end
  end

  // adder tree, the rounding half of H added at the last level
  logic signed [ACC_W-1:0] sum8_re_r[8];
  logic signed [ACC_W-1:0] sum8_im_r[8];
  logic signed [ACC_W-1:0] sum4_re_r[4];
  logic signed [ACC_W-1:0] sum4_im_r[4];
  logic signed [ACC_W-1:0] sum2_re_r[2];
  logic signed [ACC_W-1:0] sum2_im_r[2];
  logic signed [ACC_W-1:0] sum_re_r;
  logic signed [ACC_W-1:0] sum_im_r;
  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        sum8_re_r[tap] <= ACC_W'(prod_rr_r[tap]) - ACC_W'(prod_ii_r[tap]);
        sum8_im_r[tap] <= ACC_W'(prod_ir_r[tap]) + ACC_W'(prod_ri_r[tap]);
      end
    end
    if (valid_r[1]) begin
      for (int pair = 0; pair < 4; pair++) begin
        sum4_re_r[pair] <= sum8_re_r[2*pair] + sum8_re_r[2*pair+1];
        sum4_im_r[pair] <= sum8_im_r[2*pair] + sum8_im_r[2*pair+1];
      end
    end
    if (valid_r[2]) begin
      for (int pair = 0; pair < 2; pair++) begin
        sum2_re_r[pair] <= sum4_re_r[2*pair] + sum4_re_r[2*pair+1];
        sum2_im_r[pair] <= sum4_im_r[2*pair] + sum4_im_r[2*pair+1];
      end
    end
    if (valid_r[3]) begin
      sum_re_r <= sum2_re_r[0] + sum2_re_r[1] + ACC_W'(1 << (H_SHIFT - 1));
      sum_im_r <= sum2_im_r[0] + sum2_im_r[1] + ACC_W'(1 << (H_SHIFT - 1));
    end
  end

  // shift and saturate to the channel estimate
  function automatic logic signed [H_W-1:0] round_h(input logic signed [ACC_W-1:0] value);
    logic signed [ACC_W-1:0] shifted;
    shifted = value >>> H_SHIFT;
    if (shifted > ACC_W'((1 << (H_W - 1)) - 1)) return H_W'((1 << (H_W - 1)) - 1);
    if (shifted < -ACC_W'(1 << (H_W - 1))) return H_W'(-(1 << (H_W - 1)));
    return H_W'(shifted);
  endfunction

  zk_chest_h_t h_r;
  always_ff @(posedge i_clk) begin
    if (valid_r[4]) begin
      h_r.re <= round_h(sum_re_r);
      h_r.im <= round_h(sum_im_r);
    end
  end

  // Y conj(H) and |H|^2
  logic signed [Z_W-1:0] yr_hr_r;
  logic signed [Z_W-1:0] yi_hi_r;
  logic signed [Z_W-1:0] yi_hr_r;
  logic signed [Z_W-1:0] yr_hi_r;
  logic [U_W-1:0] hr_sq_r;
  logic [U_W-1:0] hi_sq_r;
  always_ff @(posedge i_clk) begin
    if (valid_r[5]) begin
      yr_hr_r <= Z_W'(y_r[5].re) * Z_W'(h_r.re);
      yi_hi_r <= Z_W'(y_r[5].im) * Z_W'(h_r.im);
      yi_hr_r <= Z_W'(y_r[5].im) * Z_W'(h_r.re);
      yr_hi_r <= Z_W'(y_r[5].re) * Z_W'(h_r.im);
      hr_sq_r <= U_W'(unsigned'(32'(h_r.re) * 32'(h_r.re)));
      hi_sq_r <= U_W'(unsigned'(32'(h_r.im) * 32'(h_r.im)));
    end
  end

  logic signed [Z_W-1:0] z_re_r[6];
  logic signed [Z_W-1:0] z_im_r[6];
  logic [U_W-1:0] u_r;
  always_ff @(posedge i_clk) begin
    if (valid_r[6]) begin
      z_re_r[0] <= yr_hr_r + yi_hi_r;
      z_im_r[0] <= yi_hr_r - yr_hi_r;
      u_r <= hr_sq_r + hi_sq_r;
    end
    for (int stage = 1; stage < 6; stage++) begin
      if (valid_r[6+stage]) begin
        z_re_r[stage] <= z_re_r[stage-1];
        z_im_r[stage] <= z_im_r[stage-1];
      end
    end
  end

  // leading one and mantissa index
  logic [LZ_W-1:0] n_r[7];
  logic [U_W-1:0] u_shift_r;
  logic zero_r[7];
  always_ff @(posedge i_clk) begin
    if (valid_r[7]) begin
      n_r[0] <= msb_index(32'(u_r));
      zero_r[0] <= (u_r == '0);
      u_shift_r <= u_r;
    end
    for (int stage = 1; stage < 7; stage++) begin
      if (valid_r[7+stage]) begin
        n_r[stage] <= n_r[stage-1];
        zero_r[stage] <= zero_r[stage-1];
      end
    end
  end

  logic [6:0] mantissa_r;
  // only the seven bits below the leading one are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [U_W-1:0] normalized;
  /* verilator lint_on UNUSEDSIGNAL */
  assign normalized = u_shift_r << (LZ_W'(unsigned'(U_W - 1)) - n_r[0]);
  always_ff @(posedge i_clk) begin
    if (valid_r[8]) mantissa_r <= normalized[U_W-2-:7];
  end

  // CSI against the symbol's base
  logic signed [CSI_BASE_W-1:0] csi_base_r;
  logic signed [CSI_BASE_W:0] csi_level;
  logic [CELL_CSI_W-1:0] csi_r[5];
  assign csi_level = $signed({1'b0, CSI_BASE_W'({n_r[1], mantissa_r[6:4]})}) -
      (CSI_BASE_W + 1)'(csi_base_r);
  always_ff @(posedge i_clk) begin
    if (valid_r[9] && meta_r[9].first) csi_base_r <= i_csi_base;
    if (valid_r[9]) begin
      if (csi_level < (CSI_BASE_W + 1)'(4)) csi_r[0] <= '0;
      else if (csi_level >= (CSI_BASE_W + 1)'(4 * 15)) csi_r[0] <= CELL_CSI_W'(15);
      else csi_r[0] <= CELL_CSI_W'(unsigned'(csi_level >>> 2));
    end
    for (int stage = 1; stage < 5; stage++) begin
      if (valid_r[9+stage]) csi_r[stage] <= csi_r[stage-1];
    end
  end

  logic [RECIP_W-1:0] recip_r;
  always_ff @(posedge i_clk) begin
    if (valid_r[9]) recip_r <= RECIP[mantissa_r];
  end

  // constellation scale
  logic [14:0] kq;
  always_comb begin
    case (meta_r[10].modulation)
      MOD_16QAM: kq = KQ_16QAM;
      MOD_64QAM: kq = KQ_64QAM;
      MOD_DQPSK, MOD_QPSK, MOD_NONE: kq = KQ_QPSK;
      default: kq = KQ_QPSK;
    endcase
  end

  logic [30:0] scale_r;
  logic [15:0] scale16_r;
  always_ff @(posedge i_clk) begin
    if (valid_r[10]) scale_r <= 31'(recip_r) * 31'(kq);
    if (valid_r[11]) scale16_r <= 16'((32'(scale_r) + 32'h4000) >> 15);
  end

  // the 27 x 16 scale product is split at bit 8 and summed with the rounding half
  localparam int PART_W = Z_W + 9;
  logic signed [PART_W-1:0] low_re_r;
  logic signed [PART_W-1:0] low_im_r;
  logic signed [PART_W-1:0] high_re_r;
  logic signed [PART_W-1:0] high_im_r;
  always_ff @(posedge i_clk) begin
    if (valid_r[12]) begin
      low_re_r  <= PART_W'(z_re_r[5]) * PART_W'($signed({1'b0, scale16_r[7:0]}));
      low_im_r  <= PART_W'(z_im_r[5]) * PART_W'($signed({1'b0, scale16_r[7:0]}));
      high_re_r <= PART_W'(z_re_r[5]) * PART_W'($signed({1'b0, scale16_r[15:8]}));
      high_im_r <= PART_W'(z_im_r[5]) * PART_W'($signed({1'b0, scale16_r[15:8]}));
    end
  end

  logic signed [PZ_W-1:0] rounded_re_r;
  logic signed [PZ_W-1:0] rounded_im_r;
  logic signed [PZ_W-1:0] half;
  assign half = PZ_W'(1) <<< (OUT_SHIFT_W'(n_r[5]) + OUT_SHIFT_W'(unsigned'(6)));
  always_ff @(posedge i_clk) begin
    if (valid_r[13]) begin
      rounded_re_r <= PZ_W'(low_re_r) + (PZ_W'(high_re_r) <<< 8) + half;
      rounded_im_r <= PZ_W'(low_im_r) + (PZ_W'(high_im_r) <<< 8) + half;
    end
  end

  function automatic logic signed [CELL_IQ_W-1:0] sat_cell(input logic signed [PZ_W-1:0] value);
    if (value > PZ_W'(CELL_MAX)) return CELL_IQ_W'(CELL_MAX);
    if (value < -PZ_W'(CELL_MAX)) return CELL_IQ_W'(-CELL_MAX);
    return CELL_IQ_W'(value);
  endfunction

  // differential cells, rounded and shifted in stage 13 and saturated in stage 14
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
    if (valid_r[13] && !meta_r[13].coherent) begin
      dq_re_r <= dq_scaled(y_r[13].re, meta_r[13].dq_shift);
      dq_im_r <= dq_scaled(y_r[13].im, meta_r[13].dq_shift);
    end
  end

  zk_cell_t cell_r;
  always_ff @(posedge i_clk) begin
    if (valid_r[14]) begin
      if (!meta_r[14].coherent) begin
        cell_r.i   <= dq_cell(dq_re_r);
        cell_r.q   <= dq_cell(dq_im_r);
        cell_r.csi <= meta_r[14].erase ? '0 : CELL_CSI_W'(DQPSK_CSI);
      end else if (zero_r[6]) begin
        cell_r <= '0;
      end else begin
        cell_r.i <= sat_cell(rounded_re_r >>> (OUT_SHIFT_W'(n_r[6]) + OUT_SHIFT_W'(unsigned'(7))));
        cell_r.q <= sat_cell(rounded_im_r >>> (OUT_SHIFT_W'(n_r[6]) + OUT_SHIFT_W'(unsigned'(7))));
        cell_r.csi <= meta_r[14].erase ? '0 : csi_r[4];
      end
    end
  end

  assign o_valid = valid_r[15];
  assign o_cell  = cell_r;
  assign o_meta  = meta_r[15];

endmodule
