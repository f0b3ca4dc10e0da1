module zk_pilot
  import zk_build_pkg::*;
  import zk_pkg::*;
  import zk_pilot_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_dp_rst_n,
    input  logic                 i_test_mode,
    input  logic                 i_gi_lock,
    input  zk_mode_e             i_mode,
    input  zk_param_set_t        i_param_sets  [2],
    input  zk_epoch_t            i_epoch,
    input  logic                 i_frame_valid,
    input  logic                 i_frame_load,
    input  logic                 i_frame_force,
    input  logic          [ 7:0] i_frame_seq,
    input  logic          [ 7:0] i_frame_symbol,
    input  logic          [ 3:0] i_hyst_offset,
    input  logic          [ 3:0] i_hyst_sp,
    input  logic                 i_fd_valid,
    output logic                 o_fd_ready,
    input  zk_cplx_t             i_fd_data,
    // only carrier, symbol start and impulse come from zk_fft
    /* verilator lint_off UNUSEDSIGNAL */
    input  zk_tag_t              i_fd_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed   [ 7:0] i_fd_exp,
    input  logic signed   [12:0] i_fd_move,
    output logic                 o_fd_valid,
    input  logic                 i_fd_ready,
    output zk_cplx_t             o_fd_data,
    output zk_tag_t              o_fd_tag,
    output logic signed   [ 7:0] o_fd_exp,
    output logic                 o_tm_valid,
    input  logic                 i_tm_ready,
    output zk_pilot_tm_t         o_tm_item,
    output logic                 o_offset_valid,
    output logic signed   [ 6:0] o_offset,
    output logic                 o_cfo_valid,
    output logic signed   [15:0] o_cfo,
    output logic                 o_sfo_valid,
    output logic signed   [23:0] o_sfo,
    output logic                 o_offset_lock,
    output logic                 o_sp_lock,
    output logic                 o_busy,
    input  zk_tbus_req_t         i_tbus_req,
    output zk_tbus_rsp_t         o_tbus_rsp
);

  localparam int X_W = CARRIER_W + 2;
  localparam logic [3:0] LOG2_MIN = 4'(unsigned'(FFT_LOG2_MIN));
  localparam int MOVE_W = 13;
  localparam int CAND_W = 7;
  localparam logic [6:0] PRIME_LAST = 7'(unsigned'(2 * OFFSET_MAX - 1));
  localparam logic [2:0] CPE_LAST = 3'd3;

  typedef enum logic [3:0] {
    P_IDLE,
    P_SEEK_IN,
    P_PRIME,
    P_INJECT,
    P_IN,
    P_ABORT,
    P_DRAIN_IN,
    P_DECIDE,
    P_APPLY,
    P_CPE,
    P_SEEK_OUT,
    P_OUT,
    P_CLOSE
  } phase_e;

  logic rst_n;
  assign rst_n = i_rst_n && i_dp_rst_n;

  phase_e state_r;
  logic   accept;
  logic   ready_r;
  assign o_fd_ready = ready_r;
  assign accept = i_fd_valid && ready_r;

  // first carrier of the next symbol
  logic pend_valid_r;
  zk_cplx_t pend_data_r;
  zk_carrier_t pend_carrier_r;
  logic pend_impulse_r;
  logic signed [7:0] pend_exp_r;
  logic signed [MOVE_W-1:0] pend_move_r;
  zk_mode_e pend_mode_r;
  logic capture_first;
  assign capture_first = accept && i_fd_tag.symbol_start &&
      ((state_r == P_IDLE) || (state_r == P_IN));

  // symbol geometry
  zk_mode_e mode_r;
  zk_carrier_t c0_r;
  zk_carrier_t c1_r;
  logic [9:0] seg_len;
  zk_carrier_t band_last;
  zk_carrier_t band_half;
  logic [3:0] fft_bits;
  logic [MOVE_W-1:0] fft_mask;
  logic [1:0] mode_index;
  assign seg_len = seg_carriers(mode_r);
  assign band_last = 13'd13 * CARRIER_W'(seg_len);
  assign band_half = band_last >> 1;
  assign mode_index = mode_r;
  assign fft_bits = LOG2_MIN + 4'(mode_index);
  assign fft_mask = MOVE_W'((14'd1 << fft_bits) - 14'd1);

  logic impulse_r;
  logic signed [7:0] exp_r;
  logic usable_r;
  logic theta_clear_r;
  logic prev_ok_r;
  logic prev_locked_r;
  zk_mode_e prev_mode_r;
  zk_carrier_t prev_c0_r;
  logic prev_impulse_r;
  logic bank_r;

  // window ramp and SP slot
  logic ramp_ready;
  logic in_sp_slot;
  logic [1:0] in_sp_index;
  logic [MOVE_W-1:0] angle;

  // walker
  logic walk_start;
  logic signed [X_W-1:0] walk_x;
  logic walk_step;
  logic walk_ready;
  logic walk_valid;
  zk_pilot_class_t walk_class;
  logic pos_rd;
  logic [POS_ADDR_W-1:0] pos_rd_addr;
  logic ref_rd;
  logic [REF_ADDR_W-1:0] ref_rd_addr;
  logic [31:0] pos_coh_word;
  logic [31:0] pos_dif_word;
  logic [31:0] ref_word;

  // input pipeline
  logic in_clear;
  logic in_valid;
  zk_cplx_t in_data;
  zk_carrier_t in_carrier;
  logic in_step;
  logic in_bank_we;
  logic [BANK_ADDR_W-1:0] in_bank_addr;
  zk_cplx_t in_bank_wdata;
  zk_cplx_t prev_rdata;
  logic in_busy;
  logic signed [ACC_W-1:0] metric[CANDIDATES];
  logic signed [ACC_W-1:0] low_re;
  logic signed [ACC_W-1:0] low_im;
  logic signed [ACC_W-1:0] high_re;
  logic signed [ACC_W-1:0] high_im;
  logic [ACC_W-1:0] power[4];

  // twiddle
  logic signed [FD_W-1:0] w_re;
  logic signed [FD_W-1:0] w_im;
  logic signed [FD_W-1:0] cpe_re_r;
  logic signed [FD_W-1:0] cpe_im_r;
  logic [MOVE_W-1:0] twiddle_angle;

  // decisions
  logic scan_done_r;
  logic angles_done_r;
  logic measure;
  logic group_start;
  logic offset_lock_nxt;
  logic [ANGLE_W-1:0] theta;
  logic [7:0] symbol;
  logic [7:0] symbol_seq;
  logic frame_start;
  zk_frame_t frame;
  zk_epoch_t epoch;
  zk_layer_param_t [LAYERS_MAX-1:0] layers;
  logic [3:0] sfo_shift;

  // output pipeline
  logic out_issue;
  logic out_can_issue;
  logic out_idle;
  zk_carrier_t out_x_r;
  zk_carrier_t out_x_d_r;
  logic out_done_r;
  logic out_close;
  zk_tag_t out_tag;
  logic out_flip;
  logic out_tm;
  logic [1:0] out_code_coh;
  logic [1:0] out_code_dif;

  // Unit clock. Frame timing and the GI lock are levels that the decisions and the
  // history follow, so their edges count as activity.
  logic clk;
  logic activity;
  logic frame_valid_r;
  logic gi_lock_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_valid_r <= 1'b0;
      gi_lock_r <= 1'b0;
    end else begin
      frame_valid_r <= i_frame_valid;
      gi_lock_r <= i_gi_lock;
    end
  end

  assign activity = i_fd_valid || o_busy || (state_r != P_IDLE) || pend_valid_r || in_busy
      || !out_idle || o_fd_valid || o_tm_valid || o_offset_valid || o_cfo_valid || o_sfo_valid
      || (i_frame_valid != frame_valid_r) || (i_gi_lock != gi_lock_r) || i_frame_load
      || i_frame_force || i_tbus_req.valid || o_tbus_rsp.ack;

  zk_idle_cg u_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(rst_n),
      .i_test_mode(i_test_mode),
      .i_activity(activity),
      .o_clk     (clk)
  );

  // phase sequencing
  logic [CAND_W-1:0] prime_r;
  logic [2:0] cpe_wait_r;
  logic in_last;
  assign in_last = accept && (state_r == P_IN) && (i_fd_tag.carrier == c1_r);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= P_IDLE;
      ready_r <= 1'b0;
      pend_valid_r <= 1'b0;
      prime_r <= '0;
      out_done_r <= 1'b0;
      cpe_wait_r <= '0;
    end else begin
      case (state_r)
        P_IDLE: begin
          ready_r <= !capture_first && !pend_valid_r;
          if (pend_valid_r) begin
            state_r <= P_SEEK_IN;
          end
        end
        P_SEEK_IN: begin
          prime_r <= '0;
          if (walk_ready && ramp_ready) begin
            state_r <= P_PRIME;
          end
        end
        P_PRIME: begin
          prime_r <= prime_r + 7'd1;
          if (prime_r == PRIME_LAST) begin
            state_r <= P_INJECT;
          end
        end
        P_INJECT: begin
          pend_valid_r <= 1'b0;
          ready_r <= 1'b1;
          state_r <= P_IN;
        end
        P_IN: begin
          if (capture_first) begin
            ready_r <= 1'b0;
            state_r <= P_ABORT;
          end else if (in_last) begin
            ready_r <= 1'b0;
            state_r <= P_DRAIN_IN;
          end
        end
        P_ABORT: begin
          if (!in_busy) begin
            state_r <= P_SEEK_IN;
          end
        end
        P_DRAIN_IN: begin
          if (!in_busy) begin
            state_r <= P_DECIDE;
          end
        end
        P_DECIDE: begin
          if (scan_done_r && angles_done_r) begin
            state_r <= P_APPLY;
          end
        end
        P_APPLY: begin
          cpe_wait_r <= '0;
          state_r <= P_CPE;
        end
        P_CPE: begin
          cpe_wait_r <= cpe_wait_r + 3'd1;
          if (cpe_wait_r == CPE_LAST) begin
            state_r <= P_SEEK_OUT;
          end
        end
        P_SEEK_OUT: begin
          out_done_r <= 1'b0;
          if (walk_ready) begin
            state_r <= P_OUT;
          end
        end
        P_OUT: begin
          if (out_issue && (out_x_r == c1_r)) begin
            out_done_r <= 1'b1;
          end
          if (out_done_r && out_idle) begin
            state_r <= P_CLOSE;
          end
        end
        P_CLOSE: begin
          ready_r <= 1'b1;
          state_r <= P_IDLE;
        end
        default: state_r <= P_IDLE;
      endcase
      if (capture_first) begin
        pend_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture_first) begin
      pend_data_r    <= i_fd_data;
      pend_carrier_r <= i_fd_tag.carrier;
      pend_impulse_r <= i_fd_tag.impulse;
      pend_exp_r     <= i_fd_exp;
      pend_move_r    <= i_fd_move;
      pend_mode_r    <= i_mode;
    end
  end

  // symbol start
  logic seek_in_entry;
  assign seek_in_entry = ((state_r == P_IDLE) && pend_valid_r) || ((state_r == P_ABORT) && !in_busy);

  always_ff @(posedge clk) begin
    if (seek_in_entry) begin
      mode_r    <= pend_mode_r;
      c0_r      <= pend_carrier_r;
      impulse_r <= pend_impulse_r;
      exp_r     <= pend_exp_r;
    end
  end

  // range end from the first carrier
  always_ff @(posedge clk) begin
    if (state_r == P_SEEK_IN) begin
      c1_r <= (c0_r == '0) ? band_last : band_last - 13'd1 - c0_r;
      usable_r <= prev_ok_r && (prev_mode_r == mode_r) && (prev_c0_r == c0_r);
      theta_clear_r <= !prev_locked_r || (prev_mode_r != mode_r);
    end
  end

  assign walk_start = seek_in_entry || (state_r == P_CPE && cpe_wait_r == CPE_LAST);
  assign walk_x = (state_r == P_CPE) ? $signed(
      {2'b00, c0_r}
  ) : $signed(
      {2'b00, pend_carrier_r}
  ) - 15'sd32;

  zk_pilot_ramp u_ramp (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_start   (seek_in_entry),
      .i_seek    (state_r == P_SEEK_IN),
      .i_valid   (in_valid),
      .i_move    (pend_move_r),
      .i_mode    (pend_mode_r),
      .i_carrier (pend_carrier_r),
      .i_fft_bits(fft_bits),
      .i_fft_mask(fft_mask),
      .o_ready   (ramp_ready),
      .o_angle   (angle),
      .o_sp_slot (in_sp_slot),
      .o_sp_index(in_sp_index)
  );

  // carriers into the input pipeline
  assign in_valid = (state_r == P_INJECT) || (accept && (state_r == P_IN) && !capture_first);
  assign in_data = (state_r == P_INJECT) ? pend_data_r : i_fd_data;
  assign in_carrier = (state_r == P_INJECT) ? c0_r : i_fd_tag.carrier;
  assign in_clear = seek_in_entry;

  zk_pilot_walk u_walk (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_start   (walk_start),
      .i_mode    ((state_r == P_CPE) ? mode_r : pend_mode_r),
      .i_x       (walk_x),
      .i_step    (walk_step),
      .o_ready   (walk_ready),
      .o_pos_rd  (pos_rd),
      .o_pos_addr(pos_rd_addr),
      .o_ref_rd  (ref_rd),
      .o_ref_addr(ref_rd_addr),
      .i_pos_coh (pos_coh_word),
      .i_pos_dif (pos_dif_word),
      .i_ref     (ref_word),
      .o_valid   (walk_valid),
      .o_class   (walk_class)
  );

  assign walk_step = (state_r == P_PRIME) || in_step || out_issue;

  // carrier kind and tag
  logic flag_union;
  logic flag_fixed;
  logic flag_est;
  logic flag_sp;
  logic flag_sp_unknown;

  zk_pilot_kind u_kind (
      .i_layers         (layers),
      .i_class          (walk_class),
      .i_symbol         (symbol),
      .i_carrier        (out_x_d_r),
      .i_c0             (c0_r),
      .i_frame_start    (frame_start),
      .i_frame          (frame),
      .i_epoch          (epoch),
      .i_impulse        (impulse_r),
      .o_flag_union     (flag_union),
      .o_flag_fixed     (flag_fixed),
      .o_flag_est       (flag_est),
      .o_flag_sp        (flag_sp),
      .o_flag_sp_unknown(flag_sp_unknown),
      .o_tag            (out_tag),
      .o_flip           (out_flip),
      .o_tm             (out_tm),
      .o_code_coh       (out_code_coh),
      .o_code_dif       (out_code_dif)
  );

  zk_pilot_tables u_tables (
      .i_clk     (clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(i_dp_rst_n),
      .i_test_mode(i_test_mode),
      .i_pos_rd  (pos_rd),
      .i_pos_addr(pos_rd_addr),
      .i_ref_rd  (ref_rd),
      .i_ref_addr(ref_rd_addr),
      .o_pos_coh (pos_coh_word),
      .o_pos_dif (pos_dif_word),
      .o_ref     (ref_word),
      .i_tbus_req(i_tbus_req),
      .o_tbus_rsp(o_tbus_rsp)
  );

  // sines and cosines, three clocks from angle to value
  assign twiddle_angle = (state_r == P_CPE) ? 13'(({3'b000, theta} + 19'd4) >> 3) : angle;

  zk_fft_twiddle u_twiddle (
      .i_clk  (clk),
      .i_en   (state_r != P_IDLE),
      .i_angle(twiddle_angle),
      .o_re   (w_re),
      .o_im   (w_im)
  );

  always_ff @(posedge clk) begin
    if (state_r == P_CPE && cpe_wait_r == CPE_LAST) begin
      cpe_re_r <= w_re;
      cpe_im_r <= w_im;
    end
  end

  logic signed [ACC_W-1:0] metric_cross[CANDIDATES];
  logic [SP_COUNT_W-1:0] sp_count[4];
  logic sp_unknown;

  zk_pilot_in u_in (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_clear          (in_clear),
      .i_clear_metric   (in_clear && group_start),
      .i_metric_en      (measure),
      .i_prev_ok        (usable_r),
      .i_valid          (in_valid),
      .i_data           (in_data),
      .i_addr           (BANK_ADDR_W'(in_carrier - c0_r)),
      .i_upper          (in_carrier >= band_half),
      .i_sp_slot        (in_sp_slot),
      .i_sp_index       (in_sp_index),
      .i_w_re           (w_re),
      .i_w_im           (w_im),
      .i_flag_valid     (walk_valid && (state_r != P_OUT) && (state_r != P_SEEK_OUT)),
      .i_flag_union     (flag_union),
      .i_flag_fixed     (flag_fixed),
      .i_flag_est       (flag_est),
      .i_flag_sp        (flag_sp),
      .i_flag_sp_unknown(flag_sp_unknown),
      .o_step           (in_step),
      .o_bank_we        (in_bank_we),
      .o_bank_addr      (in_bank_addr),
      .o_bank_wdata     (in_bank_wdata),
      .i_bank_rdata     (prev_rdata),
      .o_busy           (in_busy),
      .o_metric         (metric),
      .o_metric_cross   (metric_cross),
      .o_low_re         (low_re),
      .o_low_im         (low_im),
      .o_high_re        (high_re),
      .o_high_im        (high_im),
      .o_power          (power),
      .o_count          (sp_count),
      .o_unknown        (sp_unknown)
  );

  // symbol banks
  logic [BANK_ADDR_W-1:0] out_addr;
  zk_cplx_t out_rdata;
  assign out_addr = BANK_ADDR_W'(out_x_r - c0_r);

  zk_pilot_bank u_bank (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_test_mode (i_test_mode),
      .i_bank      (bank_r),
      .i_prev_ok   (usable_r),
      .i_in_we     (in_bank_we),
      .i_in_addr   (in_bank_addr),
      .i_in_wdata  (in_bank_wdata),
      .o_prev_rdata(prev_rdata),
      .i_out_rd    (out_issue),
      .i_out_addr  (out_addr),
      .o_out_rdata (out_rdata)
  );

  // decisions of the symbol
  zk_pilot_decide u_decide (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_restart        (!i_gi_lock),
      .i_drain          (state_r == P_DRAIN_IN),
      .i_decide         (state_r == P_DECIDE),
      .i_apply          (state_r == P_APPLY),
      .i_symbol_start   (seek_in_entry),
      .i_usable         (usable_r),
      .i_impulse        (impulse_r),
      .i_prev_impulse   (prev_impulse_r),
      .i_metric         (metric),
      .i_metric_cross   (metric_cross),
      .i_power          (power),
      .i_count          (sp_count),
      .i_unknown        (sp_unknown),
      .i_frame_valid    (i_frame_valid),
      .i_frame_load     (i_frame_load),
      .i_frame_force    (i_frame_force),
      .i_frame_seq      (i_frame_seq),
      .i_frame_symbol   (i_frame_symbol),
      .i_hyst_offset    (i_hyst_offset),
      .i_hyst_sp        (i_hyst_sp),
      .i_param_sets     (i_param_sets),
      .i_epoch          (i_epoch),
      .o_scan_done      (scan_done_r),
      .o_measure        (measure),
      .o_group_start    (group_start),
      .o_offset_lock_nxt(offset_lock_nxt),
      .o_offset_valid   (o_offset_valid),
      .o_offset         (o_offset),
      .o_offset_lock    (o_offset_lock),
      .o_sp_lock        (o_sp_lock),
      .o_symbol         (symbol),
      .o_symbol_seq     (symbol_seq),
      .o_frame_start    (frame_start),
      .o_frame          (frame),
      .o_epoch          (epoch),
      .o_layers         (layers)
  );

  // drift, slope and CPE
  assign sfo_shift = ((c0_r == '0) ? 4'd6 : 4'd10) - 4'(mode_index);

  zk_pilot_estimate u_estimate (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start      (state_r == P_DRAIN_IN && !in_busy),
      .i_decide     (state_r == P_DECIDE),
      .i_apply      (state_r == P_APPLY),
      .i_theta_clear(theta_clear_r),
      .i_measure    (measure),
      .i_offset_lock(offset_lock_nxt),
      .i_fft_bits   (fft_bits),
      .i_sfo_shift  (sfo_shift),
      .i_low_re     (low_re),
      .i_low_im     (low_im),
      .i_high_re    (high_re),
      .i_high_im    (high_im),
      .o_angles_done(angles_done_r),
      .o_theta      (theta),
      .o_cfo_valid  (o_cfo_valid),
      .o_cfo        (o_cfo),
      .o_sfo_valid  (o_sfo_valid),
      .o_sfo        (o_sfo)
  );

  // bank swap and history
  // The symbol after an abandoned one has no usable predecessor, although the
  // other bank still holds the last complete symbol. It keeps theta all the same,
  // because only a loss of GI lock, a reset or a new mode restarts the CPE.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_ok_r <= 1'b0;
      prev_locked_r <= 1'b0;
      bank_r <= 1'b0;
    end else if (state_r == P_CLOSE) begin
      bank_r <= !bank_r;
      prev_ok_r <= i_gi_lock;
      prev_locked_r <= i_gi_lock;
      prev_mode_r <= mode_r;
      prev_c0_r <= c0_r;
      prev_impulse_r <= impulse_r;
    end else if (!i_gi_lock) begin
      prev_ok_r <= 1'b0;
      prev_locked_r <= 1'b0;
    end else if (state_r == P_ABORT) begin
      prev_ok_r <= 1'b0;
    end
  end

  // output phase
  assign out_issue = rst_n && (state_r == P_OUT) && walk_ready && !out_done_r && out_can_issue;
  assign out_close = (state_r == P_CLOSE);

  always_ff @(posedge clk) begin
    if (state_r == P_SEEK_OUT) begin
      out_x_r <= c0_r;
    end else if (out_issue) begin
      out_x_r <= out_x_r + 13'd1;
    end
    if (out_issue) begin
      out_x_d_r <= out_x_r;
    end
  end

  zk_pilot_out u_out (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_issue    (out_issue),
      .o_can_issue(out_can_issue),
      .o_idle     (out_idle),
      .i_valid    (walk_valid && (state_r == P_OUT)),
      .i_rdata    (out_rdata),
      .i_tag      (out_tag),
      .i_exp      (exp_r),
      .i_flip     (out_flip),
      .i_tm       (out_tm),
      .i_code_coh (out_code_coh),
      .i_code_dif (out_code_dif),
      .i_seq      (symbol_seq),
      .i_close    (out_close),
      .i_w_re     (cpe_re_r),
      .i_w_im     (cpe_im_r),
      .o_fd_valid (o_fd_valid),
      .i_fd_ready (i_fd_ready),
      .o_fd_data  (o_fd_data),
      .o_fd_tag   (o_fd_tag),
      .o_fd_exp   (o_fd_exp),
      .o_tm_valid (o_tm_valid),
      .i_tm_ready (i_tm_ready),
      .o_tm_item  (o_tm_item)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_busy <= 1'b0;
    end else begin
      o_busy <= (state_r != P_IDLE) || pend_valid_r || o_fd_valid || o_tm_valid;
    end
  end

`ifndef SYNTHESIS
  a_fd_hold :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      (o_fd_valid && !i_fd_ready) |=> (o_fd_valid && $stable(
      o_fd_data
  ) && $stable(
      o_fd_tag
  )));
  a_tm_hold :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      (o_tm_valid && !i_tm_ready) |=> (o_tm_valid && $stable(
      o_tm_item
  )));
  a_in_order :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      (accept && state_r == P_IN && !i_fd_tag.symbol_start) |->
      (i_fd_tag.carrier > c0_r && i_fd_tag.carrier <= c1_r));
  a_no_accept_in_reset :
  assert property (@(posedge i_clk) !rst_n |=> !ready_r);
  a_clear_unusable :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      (state_r == P_APPLY && theta_clear_r) |-> !usable_r);
`endif

endmodule
