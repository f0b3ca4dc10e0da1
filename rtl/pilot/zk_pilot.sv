module zk_pilot
  import zk_build_pkg::*;
  import zk_pkg::*;
  import zk_pilot_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_dp_rst_n,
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
  localparam logic [7:0] FRAME_LAST = 8'(SYMBOLS_PER_FRAME - 1);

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
  logic prev_ok_r;
  zk_mode_e prev_mode_r;
  zk_carrier_t prev_c0_r;
  logic prev_impulse_r;
  logic bank_r;

  // window offset and ramp phase
  logic [MOVE_W-1:0] offset_acc_r;
  logic [MOVE_W-1:0] ramp_r;
  logic [MOVE_W-1:0] angle_r;
  logic signed [CARRIER_W:0] f0_r;
  logic ramp_init_r;

  // carrier position in 12 for the SP candidates
  logic [CARRIER_W-1:0] mod12_r;
  logic [3:0] mod12_step_r;
  logic [3:0] cm12_r;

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
  logic [CAND_W-1:0] scan_r;
  logic [CAND_W-1:0] best_r;
  logic signed [ACC_W-1:0] best_value_r;
  logic scan_done_r;
  logic [1:0] sp_best;
  logic [1:0] cordic_run_r;
  logic cordic_start;
  logic cordic_done;
  logic [ANGLE_W-1:0] cordic_angle;
  logic signed [ACC_W-1:0] cordic_re;
  logic signed [ACC_W-1:0] cordic_im;
  logic [ANGLE_W-1:0] angle_low_r;
  logic [ANGLE_W-1:0] angle_high_r;
  logic [ANGLE_W-1:0] angle_all_r;
  logic angles_done_r;
  logic [2:0] cpe_wait_r;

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
  logic [ANGLE_W-1:0] theta_r;
  logic [7:0] seq_r;
  logic [7:0] symbol_r;
  logic frame_start_r;
  logic [7:0] symbol_seq_r;
  logic force_pending_r;
  logic force_armed_r;
  logic [7:0] force_symbol_r;
  logic load_pending_r;
  logic [7:0] load_seq_r;
  logic [7:0] load_symbol_r;
  zk_epoch_t epoch_r;
  zk_layer_param_t [LAYERS_MAX-1:0] layers_r;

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

  // phase sequencing
  logic [CAND_W-1:0] prime_r;
  logic in_last;
  assign in_last = accept && (state_r == P_IN) && (i_fd_tag.carrier == c1_r);

  always_ff @(posedge i_clk) begin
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
          if (walk_ready && (mod12_step_r == 4'd9) && ramp_init_r) begin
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

  always_ff @(posedge i_clk) begin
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

  always_ff @(posedge i_clk) begin
    if (seek_in_entry) begin
      mode_r    <= pend_mode_r;
      c0_r      <= pend_carrier_r;
      impulse_r <= pend_impulse_r;
      exp_r     <= pend_exp_r;
    end
  end

  // range end from the first carrier
  always_ff @(posedge i_clk) begin
    if (state_r == P_SEEK_IN) begin
      c1_r <= (c0_r == '0) ? band_last : band_last - 13'd1 - c0_r;
      usable_r <= prev_ok_r && (prev_mode_r == mode_r) && (prev_c0_r == c0_r);
    end
  end

  assign walk_start = seek_in_entry || (state_r == P_CPE && cpe_wait_r == CPE_LAST);
  assign walk_x = (state_r == P_CPE) ? $signed(
      {2'b00, c0_r}
  ) : $signed(
      {2'b00, pend_carrier_r}
  ) - 15'sd32;

  // window offset, once per symbol
  logic [MOVE_W-1:0] offset_next;
  assign offset_next = (offset_acc_r + unsigned'(pend_move_r)) & MOVE_W'(
      (14'd1 << (LOG2_MIN + 4'(pend_mode_r))) - 14'd1);

  logic [MOVE_W-1:0] ramp_product;
  assign ramp_product = unsigned'(MOVE_W'(f0_r * $signed({1'b0, offset_acc_r})));

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      offset_acc_r <= '0;
      ramp_init_r  <= 1'b0;
    end else begin
      if (seek_in_entry) begin
        offset_acc_r <= offset_next;
        ramp_init_r  <= 1'b0;
      end else if (state_r == P_SEEK_IN) begin
        ramp_init_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (seek_in_entry) begin
      f0_r <= $signed({1'b0, pend_carrier_r}) -
          $signed({1'b0, 13'd13 * CARRIER_W'(seg_carriers(pend_mode_r)) >> 1});
    end
    if (state_r == P_SEEK_IN && !ramp_init_r) begin
      ramp_r <= ramp_product & fft_mask;
    end else if (in_valid) begin
      ramp_r <= (ramp_r + offset_acc_r) & fft_mask;
    end
    if (in_valid) begin
      angle_r <= ramp_r << (4'd13 - fft_bits);
    end
  end

  // c0 mod 12 by long division
  logic [CARRIER_W-1:0] mod12_div;
  assign mod12_div = 13'd12 << (4'd8 - mod12_step_r);
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      mod12_step_r <= '0;
    end else if (seek_in_entry) begin
      mod12_step_r <= '0;
    end else if (state_r == P_SEEK_IN && mod12_step_r != 4'd9) begin
      mod12_step_r <= mod12_step_r + 4'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (seek_in_entry) begin
      mod12_r <= pend_carrier_r;
    end else if (state_r == P_SEEK_IN && mod12_step_r != 4'd9) begin
      if (mod12_r >= mod12_div) begin
        mod12_r <= mod12_r - mod12_div;
      end
    end
    if (state_r == P_SEEK_IN) begin
      cm12_r <= 4'(mod12_r);
    end else if (in_valid) begin
      cm12_r <= (cm12_r == 4'd11) ? 4'd0 : cm12_r + 4'd1;
    end
  end

  // carriers into the input pipeline
  assign in_valid = (state_r == P_INJECT) || (accept && (state_r == P_IN) && !capture_first);
  assign in_data = (state_r == P_INJECT) ? pend_data_r : i_fd_data;
  assign in_carrier = (state_r == P_INJECT) ? c0_r : i_fd_tag.carrier;
  assign in_clear = seek_in_entry;

  logic in_sp_slot;
  logic [1:0] in_sp_index;
  always_comb begin
    in_sp_slot  = 1'b1;
    in_sp_index = 2'd0;
    case (cm12_r)
      4'd0: in_sp_index = 2'd0;
      4'd3: in_sp_index = 2'd1;
      4'd6: in_sp_index = 2'd2;
      4'd9: in_sp_index = 2'd3;
      default: in_sp_slot = 1'b0;
    endcase
  end

  // segment layouts of the parameter copy
  logic [12:0] seg_known;
  logic [12:0] seg_dif;
  zk_layer_e seg_layer[13];
  logic [4:0] bound_a;
  logic [4:0] bound_b;
  logic [4:0] bound_c;

  function automatic logic [4:0] used(input logic [3:0] count);
    return (count == 4'd15) ? 5'd0 : {1'b0, count};
  endfunction

  assign bound_a = used(layers_r[0].segments);
  assign bound_b = bound_a + used(layers_r[1].segments);
  assign bound_c = bound_b + used(layers_r[2].segments);

  always_comb begin
    for (int seg = 0; seg < 13; seg++) begin
      zk_mod_e modulation;
      if (5'(unsigned'(seg)) < bound_a) begin
        seg_layer[seg] = LAYER_A;
        modulation = layers_r[0].modulation;
      end else if (5'(unsigned'(seg)) < bound_b) begin
        seg_layer[seg] = LAYER_B;
        modulation = layers_r[1].modulation;
      end else if (5'(unsigned'(seg)) < bound_c) begin
        seg_layer[seg] = LAYER_C;
        modulation = layers_r[2].modulation;
      end else begin
        seg_layer[seg] = LAYER_NULL;
        modulation = MOD_NONE;
      end
      seg_known[seg] = (seg_layer[seg] != LAYER_NULL) && (modulation inside {MOD_DQPSK, MOD_QPSK,
                                                                             MOD_16QAM, MOD_64QAM});
      seg_dif[seg] = (modulation == MOD_DQPSK);
    end
  end

  // flags of the walker position
  logic class_known;
  logic class_dif;
  logic [1:0] class_code;
  logic flag_union;
  logic flag_est;
  always_comb begin
    class_known = seg_known[walk_class.segment];
    class_dif = seg_dif[walk_class.segment];
    class_code = class_dif ? walk_class.code_dif : walk_class.code_coh;
    flag_union = walk_class.inband &&
        (walk_class.band_edge || (walk_class.code_coh != CODE_NONE) || (walk_class.code_dif != CODE_NONE));
    flag_est = walk_class.band_edge || (class_known ? (class_code != CODE_NONE) :
        ((walk_class.code_coh != CODE_NONE) && (walk_class.code_dif != CODE_NONE)));
  end

  zk_pilot_walk u_walk (
      .i_clk     (i_clk),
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

  zk_pilot_tables u_tables (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(i_dp_rst_n),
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
  assign twiddle_angle = (state_r == P_CPE) ? 13'(({3'b000, theta_r} + 19'd4) >> 3) : angle_r;

  zk_fft_twiddle u_twiddle (
      .i_clk  (i_clk),
      .i_en   (state_r != P_IDLE),
      .i_angle(twiddle_angle),
      .o_re   (w_re),
      .o_im   (w_im)
  );

  always_ff @(posedge i_clk) begin
    if (state_r == P_CPE && cpe_wait_r == CPE_LAST) begin
      cpe_re_r <= w_re;
      cpe_im_r <= w_im;
    end
  end

  zk_pilot_in u_in (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_clear       (in_clear),
      .i_clear_metric(in_clear && (offset_count_r == '0)),
      .i_metric_en   (measure),
      .i_prev_ok     (usable_r),
      .i_valid       (in_valid),
      .i_data        (in_data),
      .i_addr        (BANK_ADDR_W'(in_carrier - c0_r)),
      .i_upper       (in_carrier >= band_half),
      .i_sp_slot     (in_sp_slot),
      .i_sp_index    (in_sp_index),
      .i_w_re        (w_re),
      .i_w_im        (w_im),
      .i_flag_valid  (walk_valid && (state_r != P_OUT) && (state_r != P_SEEK_OUT)),
      .i_flag_union  (flag_union),
      .i_flag_est    (flag_est),
      .o_step        (in_step),
      .o_bank_we     (in_bank_we),
      .o_bank_addr   (in_bank_addr),
      .o_bank_wdata  (in_bank_wdata),
      .i_bank_rdata  (prev_rdata),
      .o_busy        (in_busy),
      .o_metric      (metric),
      .o_low_re      (low_re),
      .o_low_im      (low_im),
      .o_high_re     (high_re),
      .o_high_im     (high_im),
      .o_power       (power)
  );

  // symbol banks
  logic [BANK_ADDR_W-1:0] out_addr;
  zk_cplx_t bank_rdata[2];
  assign out_addr   = BANK_ADDR_W'(out_x_r - c0_r);
  assign prev_rdata = bank_rdata[!bank_r];

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic own_symbol;
    logic ce;
    assign own_symbol = (bank_r == 1'(unsigned'(bank)));
    assign ce = rst_n && (own_symbol ? (in_bank_we || out_issue) : (in_bank_we && usable_r));
    zk_spram #(
        .DEPTH(BANK_DEPTH),
        .WIDTH($bits(zk_cplx_t))
    ) u_bank (
        .i_clk  (i_clk),
        .i_ce   (ce),
        .i_we   (own_symbol && in_bank_we),
        .i_addr (out_issue ? out_addr : in_bank_addr),
        .i_wdata(in_bank_wdata),
        .o_rdata(bank_rdata[bank]),
        .i_sleep(1'b0)
    );
  end

  // offset argmax, first maximum wins
  always_ff @(posedge i_clk) begin
    if (state_r == P_DRAIN_IN) begin
      scan_r <= '0;
      scan_done_r <= 1'b0;
      best_r <= '0;
      best_value_r <= metric[0];
    end else if (state_r == P_DECIDE && !scan_done_r) begin
      if (metric[scan_r] > best_value_r) begin
        best_r <= scan_r;
        best_value_r <= metric[scan_r];
      end
      if (scan_r == 7'(unsigned'(CANDIDATES - 1))) begin
        scan_done_r <= 1'b1;
      end else begin
        scan_r <= scan_r + 7'd1;
      end
    end
  end

  // SP argmax
  always_comb begin
    logic [ACC_W-1:0] top;
    sp_best = 2'd0;
    top = power[0];
    for (int slot = 1; slot < 4; slot++) begin
      if (power[slot] > top) begin
        top = power[slot];
        sp_best = 2'(unsigned'(slot));
      end
    end
  end

  // angles of the low half, the high half and both
  always_comb begin
    case (cordic_run_r)
      2'd0: begin
        cordic_re = low_re;
        cordic_im = low_im;
      end
      2'd1: begin
        cordic_re = high_re;
        cordic_im = high_im;
      end
      default: begin
        cordic_re = low_re + high_re;
        cordic_im = low_im + high_im;
      end
    endcase
  end

  // each run starts a clock after its selection is set
  logic cordic_pending_r;
  logic cordic_start_r;
  assign cordic_start = cordic_start_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      cordic_run_r <= '0;
      angles_done_r <= 1'b0;
      cordic_pending_r <= 1'b0;
      cordic_start_r <= 1'b0;
    end else begin
      cordic_start_r <= (state_r == P_DRAIN_IN && !in_busy) ||
          (cordic_done && cordic_pending_r && cordic_run_r != 2'd2);
      if (state_r == P_DRAIN_IN && !in_busy) begin
        cordic_run_r <= '0;
        angles_done_r <= 1'b0;
        cordic_pending_r <= 1'b1;
      end else if (cordic_done && cordic_pending_r) begin
        if (cordic_run_r == 2'd2) begin
          angles_done_r <= 1'b1;
          cordic_pending_r <= 1'b0;
        end else begin
          cordic_run_r <= cordic_run_r + 2'd1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cordic_done) begin
      case (cordic_run_r)
        2'd0: angle_low_r <= cordic_angle;
        2'd1: angle_high_r <= cordic_angle;
        default: angle_all_r <= cordic_angle;
      endcase
    end
  end

  zk_pilot_cordic u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_start(cordic_start),
      .i_re   (cordic_re),
      .i_im   (cordic_im),
      .o_done (cordic_done),
      .o_angle(cordic_angle)
  );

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
  assign measure = usable_r && !impulse_r && !prev_impulse_r && (settle_r == '0);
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
    sp_prev_valid_nxt = sp_prev_valid_r && usable_r;
    sp_prev_nxt = sp_prev_r;
    prev_known = sp_prev_valid_r && usable_r;
    if (!offset_lock_nxt) begin
      sp_lock_nxt = 1'b0;
      sp_agree_nxt = '0;
      sp_fail_nxt = '0;
      sp_prev_valid_nxt = 1'b0;
    end else if (!impulse_r) begin
      if (!sp_lock_r) begin
        if (prev_known && (sp_best == sp_prev_r + 2'd1)) begin
          sp_agree_nxt = sp_agree_r + 2'd1;
          if (sp_agree_r + 2'd1 >= 2'(unsigned'(LOCK_CONFIRM))) begin
            sp_lock_nxt  = 1'b1;
            sp_agree_nxt = '0;
            sp_fail_nxt  = '0;
          end
        end else begin
          sp_agree_nxt = '0;
        end
        sp_prev_nxt = sp_best;
        sp_prev_valid_nxt = 1'b1;
      end else if (sp_best == symbol_base[1:0]) begin
        sp_fail_nxt = '0;
      end else begin
        sp_fail_nxt = sp_fail_r + 4'd1;
        if (sp_fail_r + 4'd1 >= hyst_sp) begin
          sp_lock_nxt  = 1'b0;
          sp_fail_nxt  = '0;
          sp_agree_nxt = '0;
        end
      end
    end
    symbol_nxt = symbol_base;
    if (!i_frame_valid && !sp_lock_nxt) begin
      symbol_nxt = {symbol_base[7:2], sp_best};
    end
  end

  // estimates
  logic signed [ANGLE_W-1:0] drift;
  logic signed [ANGLE_W-1:0] slope;
  logic signed [ANGLE_W+9:0] cfo_wide;
  logic signed [ANGLE_W+10:0] sfo_wide;
  logic [3:0] sfo_shift;
  assign drift = $signed(angle_all_r);
  assign slope = $signed(angle_high_r - angle_low_r);
  assign cfo_wide = ((ANGLE_W + 10)'(drift) <<< 8) + ((ANGLE_W + 10)'(1) <<< (fft_bits - 4'd1));
  assign sfo_shift = ((c0_r == '0) ? 4'd6 : 4'd10) - 4'(mode_index);
  assign sfo_wide = -((ANGLE_W + 11)'(slope) <<< sfo_shift);

  function automatic logic signed [23:0] sat24(input logic signed [ANGLE_W+10:0] value);
    if (value > 27'sd8388607) begin
      return 24'sd8388607;
    end else if (value < -27'sd8388608) begin
      return -24'sd8388608;
    end
    return 24'(value);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      offset_lock_r <= 1'b0;
      offset_agree_r <= '0;
      offset_fail_r <= '0;
      settle_r <= '0;
      offset_count_r <= '0;
      sp_lock_r <= 1'b0;
      sp_agree_r <= '0;
      sp_fail_r <= '0;
      sp_prev_valid_r <= 1'b0;
      theta_r <= '0;
      seq_r <= '0;
      symbol_r <= '0;
      frame_start_r <= 1'b0;
      epoch_r <= '0;
      layers_r <= '0;
      prev_ok_r <= 1'b0;
      bank_r <= 1'b0;
      o_offset_valid <= 1'b0;
      o_cfo_valid <= 1'b0;
      o_sfo_valid <= 1'b0;
    end else begin
      o_offset_valid <= 1'b0;
      o_cfo_valid <= 1'b0;
      o_sfo_valid <= 1'b0;
      if (state_r == P_APPLY) begin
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
        symbol_seq_r <= seq_r;
        seq_r <= seq_r + 8'd1;
        frame_start_r <= i_frame_valid && (symbol_nxt == '0);
        if (!i_frame_valid || (symbol_nxt == '0)) begin
          epoch_r  <= i_epoch;
          layers_r <= i_param_sets[i_epoch[0]].layer;
        end
        if (!usable_r) begin
          theta_r <= '0;
        end else if (measure) begin
          theta_r <= theta_r + angle_all_r;
        end
        if (report) begin
          o_offset_valid <= 1'b1;
          o_offset <= offset_best;
        end
        if (measure && offset_lock_nxt) begin
          o_cfo_valid <= 1'b1;
          o_cfo <= 16'(cfo_wide >>> fft_bits);
          o_sfo_valid <= 1'b1;
          o_sfo <= sat24(sfo_wide);
        end
      end
      if (state_r == P_CLOSE) begin
        bank_r <= !bank_r;
        prev_ok_r <= 1'b1;
        prev_mode_r <= mode_r;
        prev_c0_r <= c0_r;
        prev_impulse_r <= impulse_r;
      end
    end
  end

  // frame timing requests
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      force_pending_r <= 1'b0;
      force_armed_r   <= 1'b0;
      load_pending_r  <= 1'b0;
    end else begin
      if (seek_in_entry) begin
        force_armed_r   <= force_pending_r;
        force_pending_r <= i_frame_force;
      end else if (i_frame_force) begin
        force_pending_r <= 1'b1;
      end
      if (state_r == P_APPLY) begin
        force_armed_r <= 1'b0;
      end
      if (i_frame_load) begin
        load_pending_r <= 1'b1;
      end else if (state_r == P_APPLY) begin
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

  assign o_offset_lock = offset_lock_r;
  assign o_sp_lock = sp_lock_r;

  // output phase
  assign out_issue = rst_n && (state_r == P_OUT) && walk_ready && !out_done_r && out_can_issue;
  assign out_close = (state_r == P_CLOSE);

  always_ff @(posedge i_clk) begin
    if (state_r == P_SEEK_OUT) begin
      out_x_r <= c0_r;
    end else if (out_issue) begin
      out_x_r <= out_x_r + 13'd1;
    end
    if (out_issue) begin
      out_x_d_r <= out_x_r;
    end
  end

  always_comb begin
    zk_kind_e kind;
    logic code_tm_coh;
    logic code_tm_dif;
    kind = KIND_DATA;
    if (walk_class.band_edge) begin
      kind = KIND_CP;
    end else if (!class_known) begin
      kind = KIND_NULL;
    end else if (class_code == CODE_TMCC) begin
      kind = KIND_TMCC;
    end else if (class_code == CODE_AC) begin
      kind = KIND_AC;
    end else if (class_code == CODE_CP) begin
      kind = KIND_CP;
    end else if (!class_dif && (walk_class.k12 == 4'(3 * symbol_r[1:0]))) begin
      kind = KIND_SP;
    end

    out_tag = '0;
    out_tag.symbol_start = (out_x_d_r == c0_r);
    out_tag.frame_start = (out_x_d_r == c0_r) && frame_start_r;
    out_tag.symbol = symbol_r;
    out_tag.carrier = out_x_d_r;
    out_tag.segment = walk_class.segment;
    out_tag.kind = kind;
    out_tag.layer = seg_layer[walk_class.segment];
    out_tag.epoch = epoch_r;
    out_tag.impulse = impulse_r;
    out_tag.valid = 1'b1;
    if (out_close) begin
      out_tag.symbol  = symbol_r;
      out_tag.impulse = impulse_r;
    end

    out_flip = walk_class.wi && (kind inside {KIND_SP, KIND_CP, KIND_TMCC, KIND_AC});
    code_tm_coh = (walk_class.code_coh == CODE_TMCC) || (walk_class.code_coh == CODE_AC);
    code_tm_dif = (walk_class.code_dif == CODE_TMCC) || (walk_class.code_dif == CODE_AC);
    out_code_coh = walk_class.code_coh;
    out_code_dif = walk_class.code_dif;
    if (class_known && class_dif) begin
      out_code_coh = CODE_NONE;
    end
    if (class_known && !class_dif) begin
      out_code_dif = CODE_NONE;
    end
    out_tm = !walk_class.band_edge && (class_known ? (kind inside {KIND_TMCC, KIND_AC}) :
                                  (code_tm_coh || code_tm_dif));
  end

  zk_pilot_out u_out (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_issue    (out_issue),
      .o_can_issue(out_can_issue),
      .o_idle     (out_idle),
      .i_valid    (walk_valid && (state_r == P_OUT)),
      .i_rdata    (bank_rdata[bank_r]),
      .i_tag      (out_tag),
      .i_exp      (exp_r),
      .i_flip     (out_flip),
      .i_tm       (out_tm),
      .i_code_coh (out_code_coh),
      .i_code_dif (out_code_dif),
      .i_seq      (symbol_seq_r),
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

  always_ff @(posedge i_clk) begin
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
`endif

endmodule
