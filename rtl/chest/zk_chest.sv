module zk_chest
  import zk_pkg::*;
  import zk_chest_pkg::*;
  import zk_chest_rom_pkg::*;
#(
    parameter  bit SMALL      = zk_build_pkg::SMALL_BUILD,
    parameter  int SEGMENTS   = zk_build_pkg::SEGMENTS,
    localparam int DATA_DEPTH = SMALL ? DATA_DEPTH_SMALL : CARRIERS_MAX,
    localparam int COL_DEPTH  = SMALL ? COL_DEPTH_SMALL : COL_DEPTH_LARGE,
    localparam int DATA_AW    = $clog2(DATA_DEPTH),
    localparam int COL_AW     = $clog2(COL_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,
    input logic i_test_mode,

    input zk_mode_e      i_mode,
    input zk_gi_e        i_gi,
    input zk_param_set_t i_param_sets[2],

    // carriers from zk_pilot
    input  logic                    i_fd_valid,
    output logic                    o_fd_ready,
    input  zk_cplx_t                i_fd_data,
    input  zk_tag_t                 i_fd_tag,
    input  logic signed [EXP_W-1:0] i_fd_exp,

    // cells to zk_fdi
    output logic     o_cell_valid,
    input  logic     i_cell_ready,
    output zk_cell_t o_cell_data,
    output zk_tag_t  o_cell_tag,

    // delay profile
                 input  logic     [          15:0] i_path_threshold,
                 output logic                      o_job_valid,
                 input  logic                      i_job_ready,
                 output zk_cplx_t                  o_job_data,
                 output logic                      o_job_narrow,
                 input  logic                      i_prof_valid,
                 output logic                      o_prof_ready,
                 input  zk_cplx_t                  i_prof_data,
    // the block exponent cancels in the relative threshold
    /* verilator lint_off UNUSEDSIGNAL */
    (* unused *) input  logic     [           7:0] i_prof_exp,
    /* verilator lint_on UNUSEDSIGNAL */
                 input  logic                      i_prof_last,
                 output logic                      o_path_valid,
                 output logic     [PATH_POS_W-1:0] o_first_path,
                 output logic     [PATH_POS_W-1:0] o_last_path,

    output logic o_busy
);

  localparam int WORD_W = 1 + 2 * Y_W;
  localparam int STAGES = 6;
  localparam int COL_STAGES = 5;
  localparam int EQ_STAGES = 25;
  localparam int PACE_W = $clog2(STEP_CLOCKS);
  localparam int INFLIGHT_W = 6;
  localparam int FIFO_AW = $clog2(FIFO_DEPTH);
  localparam int SEG_IDX_W = (SEGMENTS > 1) ? $clog2(SEGMENTS) : 1;

  logic dp_rst_n;
  assign dp_rst_n = i_rst_n && i_dp_rst_n;

  // unit clock, while a carrier or a profile sample arrives, a carrier waits in the input
  // register, a token is in the step pipeline or the equalizer or an output is offered
  logic clk;
  logic activity;
  logic in_valid;

  assign activity = i_fd_valid || in_valid || o_busy || o_cell_valid || o_job_valid
      || i_prof_valid || o_path_valid;

  zk_idle_cg u_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(dp_rst_n),
      .i_test_mode(i_test_mode),
      .i_activity(activity),
      .o_clk     (clk)
  );

  // step control
  logic [INFLIGHT_W-1:0] inflight_r;
  logic [FIFO_AW:0] fifo_count_r;
  logic credit;
  logic step;
  zk_chest_step_t step_nxt;
  logic [3:0] data_we;
  logic [3:0] data_re;
  logic [DATA_AW-1:0] data_waddr;
  logic [DATA_AW-1:0] data_raddr;
  logic [1:0] data_rbank;
  logic [1:0] col_we;
  logic col_re;
  logic [COL_AW-1:0] col_addr;
  logic [2*P_W-1:0] col_wdata;
  logic [1:0] capture_mode_shift;
  logic step_busy;
  logic profile_idle;
  logic [SHIFT_W-1:0] filter_shift;
  logic capture;
  logic capture_pruned;

  // steps are at least STEP_CLOCKS clocks apart
  logic [PACE_W-1:0] pace_r;
  logic paced;
  assign paced = (pace_r == PACE_W'(unsigned'(STEP_CLOCKS - 1)));

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      pace_r <= PACE_W'(unsigned'(STEP_CLOCKS - 1));
    end else if (step) begin
      pace_r <= '0;
    end else if (!paced) begin
      pace_r <= pace_r + 1'b1;
    end
  end

  assign credit = paced && ((32'(fifo_count_r) + 32'(inflight_r)) < unsigned'(FIFO_DEPTH));

  zk_chest_step #(
      .SMALL   (SMALL),
      .SEGMENTS(SEGMENTS)
  ) u_step (
      .i_clk           (clk),
      .i_rst_n         (dp_rst_n),
      .i_mode          (i_mode),
      .i_param_sets    (i_param_sets),
      .i_fd_valid      (i_fd_valid),
      .o_fd_ready      (o_fd_ready),
      .i_fd_data       (i_fd_data),
      .i_fd_tag        (i_fd_tag),
      .i_fd_exp        (i_fd_exp),
      .i_credit        (credit),
      .i_profile_idle  (profile_idle),
      .i_shift         (filter_shift),
      .o_capture       (capture),
      .o_capture_pruned(capture_pruned),
      .o_step          (step),
      .o_step_data     (step_nxt),
      .o_data_we       (data_we),
      .o_data_re       (data_re),
      .o_data_waddr    (data_waddr),
      .o_data_raddr    (data_raddr),
      .o_data_rbank    (data_rbank),
      .o_col_we        (col_we),
      .o_col_re        (col_re),
      .o_col_addr      (col_addr),
      .o_col_wdata     (col_wdata),
      .o_capture_mode_shift(capture_mode_shift),
      .o_in_valid      (in_valid),
      .o_busy          (step_busy)
  );

  // data delay, one bank per symbol
  logic [WORD_W-1:0] data_wdata;
  logic [WORD_W-1:0] data_rdata [4];
  assign data_wdata = {step_nxt.in_data, step_nxt.in_y};

  for (genvar bank = 0; bank < 4; bank++) begin : g_data
    zk_spram #(
        .DEPTH(DATA_DEPTH),
        .WIDTH(WORD_W)
    ) u_data (
        .i_clk  (clk),
        .i_test_mode(i_test_mode),
        .i_ce   (data_we[bank] || data_re[bank]),
        .i_we   (data_we[bank]),
        .i_addr (data_we[bank] ? data_waddr : data_raddr),
        .i_wdata(data_wdata),
        .o_rdata(data_rdata[bank]),
        .i_sleep(1'b0)
    );
  end

  // token stages, which hold one token at a time because steps are paced
  logic valid_r[STAGES];
  zk_chest_step_t token_r;
  logic [1:0] read_bank_r;

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) valid_r[stage] <= 1'b0;
    end else begin
      valid_r[0] <= step;
      for (int stage = 1; stage < STAGES; stage++) valid_r[stage] <= valid_r[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      token_r     <= step_nxt;
      read_bank_r <= data_rbank;
    end
  end

  // time and frequency interpolation of the pilot columns
  logic col_valid[COL_STAGES];
  zk_chest_t_t window[TAPS];
  logic [SHIFT_W-1:0] tap_shift;
  logic [1:0] tap_variant;
  logic [1:0] tap_phase;
  zk_chest_t_t column_t;
  always_comb begin
    for (int stage = 0; stage < COL_STAGES; stage++) col_valid[stage] = valid_r[stage];
  end

  zk_chest_column #(
      .SMALL(SMALL)
  ) u_column (
      .i_clk      (clk),
      .i_rst_n    (dp_rst_n),
      .i_test_mode(i_test_mode),
      .i_col_we   (col_we),
      .i_col_re   (col_re),
      .i_col_addr (col_addr),
      .i_col_wdata(col_wdata),
      .i_valid    (col_valid),
      .i_token    (token_r.col),
      .o_window   (window),
      .o_tap_shift(tap_shift),
      .o_tap_variant(tap_variant),
      .o_tap_phase(tap_phase),
      .o_column   (column_t)
  );

  // data word, registered at the RAM output and held to stage 4
  logic [WORD_W-1:0] word_r;
  always_ff @(posedge clk) begin
    if (valid_r[0] && token_r.has_out) word_r <= data_rdata[read_bank_r];
  end

  // output bookkeeping in token order
  zk_mod_e out_mod;
  logic out_coherent;
  logic out_cell;
  logic sym_pending_r;
  zk_segment_t rank_segment_r;
  logic [8:0] rank_r;
  logic [8:0] rank;
  logic [12:0] cell_index;

  zk_param_set_t out_set;
  zk_mod_e layer_mod;
  logic out_group_mixed;

  assign out_set = i_param_sets[token_r.out_epoch[0]];
  assign layer_mod = (token_r.out_layer == LAYER_NULL) ? MOD_NONE :
      out_set.layer[token_r.out_layer].modulation;
  assign out_coherent = (layer_mod == MOD_QPSK) || (layer_mod == MOD_16QAM) ||
      (layer_mod == MOD_64QAM);
  assign out_group_mixed = coherent_group_mixed(out_set) &&
      !(out_set.partial && token_r.out_segment == '0);

  // a mixed coherent group takes the 64QAM scale, the finest grid
  assign out_mod = (out_coherent && out_group_mixed) ? MOD_64QAM : layer_mod;
  assign out_cell = valid_r[4] && token_r.has_out && token_r.out_whole && word_r[WORD_W-1];
  assign rank = (sym_pending_r || rank_segment_r != token_r.out_segment) ? '0 : rank_r + 1'b1;
  assign cell_index = ((13'(token_r.out_segment) * 13'd96) << token_r.mode_shift) + 13'(rank);

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      sym_pending_r <= 1'b0;
      rank_r <= '0;
      rank_segment_r <= '0;
    end else if (valid_r[4]) begin
      if (token_r.col.first) sym_pending_r <= 1'b1;
      if (out_cell) begin
        sym_pending_r <= 1'b0;
        rank_r <= rank;
        rank_segment_r <= token_r.out_segment;
      end
    end
  end

  // differential segments: power per segment, squares and their sum in separate stages
  logic [2*Y_W-1:0] square_re_r;
  logic [2*Y_W-1:0] square_im_r;
  logic [SUM_W-1:0] power_r;
  logic [SUM_W-1:0] acc_r;
  zk_segment_t acc_segment_r;
  logic acc_active_r;
  logic acc_impulse_r;
  logic signed [EXP_W-1:0] acc_exp_r;
  logic [SUM_W-1:0] seg_sum_r[SEGMENTS];
  logic signed [EXP_W-1:0] seg_exp_r[SEGMENTS];
  logic [SUM_W-1:0] use_sum_r;
  logic signed [EXP_W-1:0] use_exp_r;
  zk_segment_t use_segment_r;
  logic use_loaded_r;

  always_ff @(posedge clk) begin
    if (valid_r[0] && token_r.has_in) begin
      square_re_r <= unsigned'(22'(token_r.in_y.re) * 22'(token_r.in_y.re));
      square_im_r <= unsigned'(22'(token_r.in_y.im) * 22'(token_r.in_y.im));
    end
    if (valid_r[1] && token_r.has_in) begin
      power_r <= SUM_W'(square_re_r) + SUM_W'(square_im_r);
    end
  end

  logic acc_restart;
  logic [SUM_W-1:0] acc_sum;
  assign acc_restart = token_r.col.first || !acc_active_r ||
      (token_r.in_segment != acc_segment_r);
  assign acc_sum = (acc_restart ? '0 : acc_r) + (token_r.in_data ? power_r : '0);

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      acc_active_r <= 1'b0;
      use_loaded_r <= 1'b0;
    end else begin
      if (valid_r[2] && token_r.has_in) acc_active_r <= !token_r.in_last;
      if (valid_r[4] && token_r.col.first) use_loaded_r <= 1'b0;
      else if (out_cell) use_loaded_r <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_r[2] && token_r.has_in) begin
      acc_r <= acc_sum;
      acc_segment_r <= token_r.in_segment;
      acc_impulse_r <= token_r.in_impulse;
      acc_exp_r <= token_r.in_exp;
      // a finished segment is committed when the next one starts
      if (acc_restart && acc_active_r && !acc_impulse_r &&
          32'(acc_segment_r) < unsigned'(SEGMENTS)) begin
        seg_sum_r[SEG_IDX_W'(acc_segment_r)] <= acc_r;
        seg_exp_r[SEG_IDX_W'(acc_segment_r)] <= acc_exp_r;
      end
      if (token_r.in_last && !token_r.in_impulse &&
          32'(token_r.in_segment) < unsigned'(SEGMENTS)) begin
        seg_sum_r[SEG_IDX_W'(token_r.in_segment)] <= acc_sum;
        seg_exp_r[SEG_IDX_W'(token_r.in_segment)] <= token_r.in_exp;
      end
    end
  end

  // pilot reference of the CSI, averaged over whole symbols
  logic [PILOT_SUM_W-1:0] pilot_acc_r;
  logic [PILOT_COUNT_W-1:0] pilot_count_r;
  logic [PILOT_SUM_W-1:0] pilot_sum;
  logic [PILOT_COUNT_W-1:0] pilot_count;
  logic ref_commit;
  logic [2:0] ref_busy_r;
  logic [PILOT_SUM_W-1:0] ref_sum_r;
  logic [PILOT_COUNT_W-1:0] ref_count_r;
  logic signed [EXP_W-1:0] ref_exp_r;
  logic [LOG8_W-1:0] ref_log_sum_r;
  logic [LOG8_W-1:0] ref_log_count_r;
  logic signed [CSI_BASE_W-1:0] ref_level_r;
  logic signed [CSI_REF_W-1:0] ref_average_r;
  logic [2:0] ref_seen_r;
  logic signed [CSI_REF_W-1:0] ref_step;
  logic signed [CSI_BASE_W-1:0] ref_rounded;
  logic signed [CSI_BASE_W-1:0] csi_base_r;

  assign pilot_sum = (token_r.col.first ? '0 : pilot_acc_r) +
      (token_r.in_pilot ? PILOT_SUM_W'(power_r) : '0);
  assign pilot_count = (token_r.col.first ? '0 : pilot_count_r) +
      PILOT_COUNT_W'(token_r.in_pilot);
  // a zero sum would give a reference of lg(0) = 0, so such a symbol is left out
  assign ref_commit = valid_r[2] && token_r.has_in && token_r.in_last &&
      !token_r.in_impulse && (pilot_sum != '0);

  always_ff @(posedge i_clk) begin
    if (valid_r[2] && token_r.has_in) begin
      pilot_acc_r   <= pilot_sum;
      pilot_count_r <= pilot_count;
    end
    if (ref_commit) begin
      ref_sum_r   <= pilot_sum;
      ref_count_r <= pilot_count;
      ref_exp_r   <= token_r.in_exp;
    end
    if (ref_busy_r[0]) begin
      ref_log_sum_r   <= log8(32'(ref_sum_r));
      ref_log_count_r <= log8(32'(ref_count_r));
    end
    if (ref_busy_r[1]) begin
      ref_level_r <= $signed(CSI_BASE_W'(ref_log_sum_r)) - $signed(CSI_BASE_W'(ref_log_count_r)) +
          (CSI_BASE_W'(ref_exp_r) <<< 4);
    end
  end

  // first-order average of the level, restarted by either reset: the first symbol loads it and
  // the gain halves with each symbol down to 2^-CSI_REF_SHIFT
  assign ref_step = ((CSI_REF_W'(ref_level_r) <<< CSI_REF_FRAC) - ref_average_r) >>> ref_seen_r;
  assign ref_rounded = CSI_BASE_W'((ref_average_r + CSI_REF_W'(2 ** (CSI_REF_FRAC - 1))) >>>
      CSI_REF_FRAC);

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      ref_busy_r    <= '0;
      ref_average_r <= '0;
      ref_seen_r    <= '0;
    end else begin
      ref_busy_r <= {ref_busy_r[1:0], ref_commit};
      if (ref_busy_r[2]) begin
        ref_average_r <= ref_average_r + ref_step;
        if (ref_seen_r != 3'(unsigned'(CSI_REF_SHIFT))) ref_seen_r <= ref_seen_r + 1'b1;
      end
    end
  end

  // CSI base of the output symbol, formed at its first step
  always_ff @(posedge i_clk) begin
    if (valid_r[4] && token_r.col.first) begin
      csi_base_r <= ref_rounded - (CSI_BASE_W'(token_r.out_exp) <<< 4) -
          CSI_BASE_W'(CSI_BASE_OFFSET);
    end
  end

  // the power is latched at the first cell of each output segment
  logic use_load;
  logic out_seg_in_build;
  assign out_seg_in_build = 32'(token_r.out_segment) < unsigned'(SEGMENTS);
  assign use_load = out_cell && (!use_loaded_r || use_segment_r != token_r.out_segment);
  always_ff @(posedge clk) begin
    if (use_load && out_seg_in_build) begin
      use_sum_r <= seg_sum_r[SEG_IDX_W'(token_r.out_segment)];
      use_exp_r <= seg_exp_r[SEG_IDX_W'(token_r.out_segment)];
    end
    if (use_load) use_segment_r <= token_r.out_segment;
  end

  // the latched power is valid one token later, so the shift is formed from the mux
  logic [SUM_W-1:0] dq_sum;
  logic signed [EXP_W-1:0] dq_exp;
  assign dq_sum = (use_load && out_seg_in_build) ?
      seg_sum_r[SEG_IDX_W'(token_r.out_segment)] : use_sum_r;
  assign dq_exp = (use_load && out_seg_in_build) ?
      seg_exp_r[SEG_IDX_W'(token_r.out_segment)] : use_exp_r;

  // the leading one and the exponent offset are registered with the token, and the shift
  // is formed from them on the way into the equalizer. t = floor(h / 2) - 6 is taken as
  // floor((h - 12) / 2), so the offset holds the constants of both h and t.
  localparam int DQ_W = 11;
  localparam int DQ_CONSTANT = 6 + 12;
  localparam logic [5:0] DQ_SHIFT_EMPTY = 6'd31;

  logic signed [DQ_W-1:0] dq_exp_diff;
  logic signed [DQ_W-1:0] dq_offset;
  logic [LZ_W-1:0] dq_log_r;
  logic signed [DQ_W-1:0] dq_offset_r;
  logic dq_empty_r;
  logic signed [DQ_W-1:0] dq_t;
  logic [5:0] dq_shift;
  assign dq_exp_diff = DQ_W'(dq_exp) - DQ_W'(token_r.out_exp);
  assign dq_offset   = (dq_exp_diff <<< 1) - $signed(DQ_W'(token_r.mode_shift)) -
      DQ_W'(DQ_CONSTANT);

  always_ff @(posedge clk) begin
    if (valid_r[4]) begin
      dq_log_r    <= msb_index(32'(dq_sum));
      dq_offset_r <= dq_offset;
      dq_empty_r  <= (dq_sum == '0);
    end
  end

  assign dq_t = ($signed(DQ_W'(dq_log_r)) + dq_offset_r) >>> 1;
  assign dq_shift = (dq_t > DQ_W'(10)) ? 6'd10 : (dq_t < -DQ_W'(7)) ? 6'b111001 :
      6'(unsigned'(dq_t));

  // equalizer input, registered in stage 5 beside the window and taps
  zk_chest_meta_t meta;
  zk_chest_meta_t meta_r;
  zk_chest_meta_t eq_meta_in;
  zk_chest_y_t y_r;
  always_comb begin
    meta = '0;
    meta.out = out_cell;
    meta.first = token_r.col.first;
    meta.coherent = out_coherent;
    meta.erase = token_r.out_impulse || !token_r.out_valid;
    meta.modulation = out_mod;
    meta.tag.symbol_start = sym_pending_r;
    meta.tag.frame_start = sym_pending_r && token_r.out_frame;
    meta.tag.frame = token_r.out_frame_number;
    meta.tag.symbol = token_r.out_symbol;
    meta.tag.carrier = cell_index;
    meta.tag.segment = token_r.out_segment;
    meta.tag.kind = KIND_DATA;
    meta.tag.layer = token_r.out_layer;
    meta.tag.epoch = token_r.out_epoch;
    meta.tag.impulse = token_r.out_impulse;
    meta.tag.valid = token_r.out_valid;
  end

  always_ff @(posedge clk) begin
    if (valid_r[4]) begin
      meta_r <= meta;
      y_r <= word_r[2*Y_W-1:0];
    end
  end

  always_comb begin
    eq_meta_in = meta_r;
    eq_meta_in.dq_shift = dq_empty_r ? DQ_SHIFT_EMPTY : dq_shift;
  end

  logic eq_valid;
  zk_cell_t eq_cell;
  // the arithmetic fields of the metadata end in the equalizer
  /* verilator lint_off UNUSEDSIGNAL */
  zk_chest_meta_t eq_meta;
  /* verilator lint_on UNUSEDSIGNAL */

  zk_chest_equalize u_equalize (
      .i_clk    (clk),
      .i_rst_n  (dp_rst_n),
      .i_valid  (valid_r[5]),
      .i_columns(window),
      .i_tap_shift(tap_shift),
      .i_tap_variant(tap_variant),
      .i_tap_phase(tap_phase),
      .i_y      (y_r),
      .i_meta   (eq_meta_in),
      .i_csi_base(csi_base_r),
      .o_valid  (eq_valid),
      .o_cell   (eq_cell),
      .o_meta   (eq_meta)
  );

  // tokens in flight, counted for the FIFO credit
  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      inflight_r <= '0;
    end else begin
      inflight_r <= inflight_r + INFLIGHT_W'(step) - INFLIGHT_W'(eq_valid);
    end
  end

  // output FIFO
  logic push;
  logic pop;
  logic [FIFO_AW-1:0] wr_ptr_r;
  logic [FIFO_AW-1:0] rd_ptr_r;
  zk_cell_t fifo_cell_r[FIFO_DEPTH];
  zk_tag_t fifo_tag_r[FIFO_DEPTH];

  assign push = eq_valid && eq_meta.out;
  assign pop  = o_cell_valid && i_cell_ready;

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      fifo_count_r <= '0;
    end else begin
      if (push) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (pop) rd_ptr_r <= rd_ptr_r + 1'b1;
      fifo_count_r <= fifo_count_r + (FIFO_AW + 1)'(push) - (FIFO_AW + 1)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      fifo_cell_r[wr_ptr_r] <= eq_cell;
      fifo_tag_r[wr_ptr_r]  <= eq_meta.tag;
    end
  end

  assign o_cell_valid = dp_rst_n && (fifo_count_r != '0);
  assign o_cell_data  = fifo_cell_r[rd_ptr_r];
  assign o_cell_tag   = fifo_tag_r[rd_ptr_r];

  // delay profile and path selection
  logic profile_busy;
  logic signed [PATH_POS_W-1:0] first_path;
  logic signed [PATH_POS_W-1:0] last_path;

  zk_chest_profile #(
      .SMALL(SMALL)
  ) u_profile (
      .i_clk           (clk),
      .i_rst_n         (dp_rst_n),
      .i_test_mode     (i_test_mode),
      .i_mode_shift    (capture_mode_shift),
      .i_gi            (i_gi),
      .i_threshold     (i_path_threshold),
      .i_capture       (capture),
      .i_capture_pruned(capture_pruned),
      .o_idle          (profile_idle),
      .o_shift         (filter_shift),
      .i_col_valid     (valid_r[4] && token_r.col.has_col && token_r.col.capture),
      .i_col_index     (token_r.col.column),
      .i_col_present   (token_r.col.present),
      .i_col_t         (column_t),
      .o_job_valid     (o_job_valid),
      .i_job_ready     (i_job_ready),
      .o_job_data      (o_job_data),
      .o_job_narrow    (o_job_narrow),
      .i_prof_valid    (i_prof_valid),
      .o_prof_ready    (o_prof_ready),
      .i_prof_data     (i_prof_data),
      .i_prof_last     (i_prof_last),
      .o_path_valid    (o_path_valid),
      .o_first_path    (first_path),
      .o_last_path     (last_path),
      .o_busy          (profile_busy)
  );

  assign o_first_path = $unsigned(first_path);
  assign o_last_path = $unsigned(last_path);

  assign o_busy = step_busy || (inflight_r != '0) || (fifo_count_r != '0) || profile_busy;

`ifndef SYNTHESIS
  // the equalizer loads the CSI base with the first step, which must carry no cell
  a_first_step_empty :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (valid_r[4] && token_r.col.first) |-> !out_cell);
  // the reference of the symbol three back settles long before the next first step
  a_reference_settled :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (valid_r[4] && token_r.col.first) |-> ref_busy_r == '0);
  a_fifo_bound :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      32'(fifo_count_r) <= unsigned'(FIFO_DEPTH));
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      push |-> (32'(fifo_count_r) != unsigned'(FIFO_DEPTH) || pop));
  // cell offered last clock and not taken
  logic held_r;
  zk_cell_t held_cell_r;
  zk_tag_t held_tag_r;
  always_ff @(posedge clk) begin
    if (!dp_rst_n) held_r <= 1'b0;
    else held_r <= o_cell_valid && !i_cell_ready;
    held_cell_r <= o_cell_data;
    held_tag_r  <= o_cell_tag;
  end

  a_cell_stable :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      held_r |-> o_cell_valid && o_cell_data == held_cell_r && o_cell_tag == held_tag_r);
  a_inflight_bound :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      32'(inflight_r) <= unsigned'(STAGES + EQ_STAGES + 1));
`endif

endmodule
