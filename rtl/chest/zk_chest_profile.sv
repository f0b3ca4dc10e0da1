module zk_chest_profile
  import zk_pkg::*;
  import zk_chest_pkg::*;
#(
    parameter  bit SMALL    = zk_build_pkg::SMALL_BUILD,
    parameter  int LOG2_MAX = zk_build_pkg::FFT_LOG2_MAX,
    localparam int AW       = LOG2_MAX - 2,
    localparam int BIN_W    = AW + 1,
    localparam int POS_W    = BIN_W + 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,

    input logic   [ 1:0] i_mode_shift,
    input zk_gi_e        i_gi,
    input logic   [15:0] i_threshold,

    // capture request from the step control
    input  logic               i_capture,
    input  logic               i_capture_pruned,
    output logic               o_idle,
    output logic               o_capturing,
    output logic [SHIFT_W-1:0] o_shift,

    // time-interpolated columns leaving stage 4
    input logic                       i_col_valid,
    input logic        [COLUMN_W-1:0] i_col_index,
    input logic                       i_col_present,
    input logic                       i_col_segment_first,
    input zk_chest_t_t                i_col_t,

    // ifft job to zk_fft and its result
    output logic     o_job_valid,
    input  logic     i_job_ready,
    output zk_cplx_t o_job_data,
    output logic     o_job_narrow,
    input  logic     i_prof_valid,
    output logic     o_prof_ready,
    input  zk_cplx_t i_prof_data,
    input  logic     i_prof_last,

    // path report to zk_sync
    output logic                         o_path_valid,
    output logic signed [PATH_POS_W-1:0] o_first_path,
    output logic signed [PATH_POS_W-1:0] o_last_path,

    output logic o_busy
);

  localparam int POWER_W = 2 * FD_W;
  localparam int LIMIT_W = POWER_W + 16;
  localparam int DIV_W = 18;
  localparam int DIV_OFFSET = 24576;
  localparam int DIV_RECIP = 43691;

  // job geometry in mode 1, shifted left by the mode
  localparam int JOB_LOG2_WHOLE = 9;
  localparam int JOB_LOG2_PRUNED = 6;
  localparam int JOB_COLUMNS_WHOLE = SEGMENTS_MAX * SEG_CARRIERS_MODE1 / 3;
  localparam int JOB_COLUMNS_PRUNED = SEG_CARRIERS_MODE1 / 3;
  localparam int JOB_FIRST_PRUNED = 2 * SEG_CARRIERS_MODE1;
  localparam int GI_SHIFT_BASE = 5;

  typedef enum logic [3:0] {
    PROF_IDLE,
    PROF_CAPTURE,
    PROF_SEND,
    PROF_RECEIVE,
    PROF_LIMIT,
    PROF_SCAN,
    PROF_SPAN,
    PROF_REPORT
  } state_e;

  state_e state_r;
  logic [3:0] span_step_r;

  // job geometry, fixed at the capture
  logic [3:0] log2_r;
  logic [BIN_W-1:0] size_r;
  logic [COLUMN_W-1:0] first_col_r;
  logic [COLUMN_W-1:0] count_r;
  logic narrow_r;
  logic pruned_job;

  assign pruned_job = SMALL || i_capture_pruned;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log2_r <= '0;
      size_r <= '0;
      first_col_r <= '0;
      count_r <= '0;
    end else if (i_capture) begin
      log2_r <= pruned_job ? 4'(unsigned'(JOB_LOG2_PRUNED)) + 4'(i_mode_shift) :
          4'(unsigned'(JOB_LOG2_WHOLE)) + 4'(i_mode_shift);
      size_r <= pruned_job ? BIN_W'(unsigned'(1 << JOB_LOG2_PRUNED)) << i_mode_shift :
          BIN_W'(unsigned'(1 << JOB_LOG2_WHOLE)) << i_mode_shift;
      first_col_r <= pruned_job ? COLUMN_W'(unsigned'(JOB_FIRST_PRUNED)) << i_mode_shift : '0;
      count_r <= pruned_job ? COLUMN_W'(unsigned'(JOB_COLUMNS_PRUNED)) << i_mode_shift :
          (COLUMN_W'(unsigned'(JOB_COLUMNS_WHOLE)) << i_mode_shift) + COLUMN_W'(1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) narrow_r <= 1'b0;
    else if (i_capture) narrow_r <= !SMALL && i_capture_pruned;
  end

  // profile RAM, job points and then the result
  logic ram_ce;
  logic ram_we;
  logic [AW-1:0] ram_addr;
  logic [2*FD_W-1:0] ram_wdata;
  logic [2*FD_W-1:0] ram_rdata;

  zk_spram #(
      .DEPTH(1 << AW),
      .WIDTH(2 * FD_W)
  ) u_profile (
      .i_clk  (i_clk),
      .i_test_mode(i_test_mode),
      .i_ce   (ram_ce),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata),
      .i_sleep(1'b0)
  );

  // capture of the present columns
  logic [COLUMN_W-1:0] col_offset;
  logic col_in_job;
  logic col_write;
  logic col_done;

  assign col_offset = i_col_index - first_col_r;
  assign col_in_job = (i_col_index >= first_col_r) && (col_offset < count_r);
  assign col_write  = (state_r == PROF_CAPTURE) && i_col_valid && col_in_job;
  assign col_done   = col_write && (col_offset == count_r - 1'b1);

  // A job is dropped before it is sent when one of its segments has present and absent columns,
  // because such gaps alias the paths into false ones, or when no column is present.
  logic group_start;
  logic group_present_r;
  logic job_mixed_r;
  logic job_any_r;
  logic job_mixed;
  logic job_drop;

  assign group_start = (col_offset == '0) || i_col_segment_first;
  assign job_mixed = job_mixed_r || (!group_start && (i_col_present != group_present_r));
  assign job_drop = job_mixed || !(job_any_r || i_col_present);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_capture) begin
      group_present_r <= 1'b0;
      job_mixed_r <= 1'b0;
      job_any_r <= 1'b0;
    end else if (col_write) begin
      group_present_r <= i_col_present;
      job_mixed_r <= job_mixed;
      job_any_r <= job_any_r || i_col_present;
    end
  end

  // job output through a two-entry buffer behind the RAM read
  logic [BIN_W-1:0] send_k_r;
  logic send_read;
  logic read_pending_r;
  logic read_zero_r;
  logic [1:0] buf_count_r;
  logic buf_rd_r;
  logic buf_wr_r;
  zk_cplx_t buf_data_r[2];
  logic buf_push;
  logic buf_pop;
  logic job_valid;
  logic send_more;
  logic send_done;
  zk_cplx_t read_point;

  assign send_more = (state_r == PROF_SEND) && (send_k_r != size_r);
  assign job_valid = (buf_count_r != '0);
  assign buf_pop = job_valid && i_job_ready;
  assign send_read = send_more && ((3'(buf_count_r) + 3'(read_pending_r) - 3'(buf_pop)) < 3'd2);
  assign buf_push = read_pending_r;
  assign read_point = read_zero_r ? '0 : zk_cplx_t'(ram_rdata);
  assign send_done = (state_r == PROF_SEND) && !send_more && !read_pending_r &&
      (buf_count_r == 2'd1) && buf_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r <= 1'b0;
      buf_count_r <= '0;
      buf_rd_r <= 1'b0;
      buf_wr_r <= 1'b0;
    end else begin
      read_pending_r <= send_read;
      buf_count_r <= buf_count_r + 2'(buf_push) - 2'(buf_pop);
      if (buf_pop) buf_rd_r <= !buf_rd_r;
      if (buf_push) buf_wr_r <= !buf_wr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == PROF_CAPTURE) send_k_r <= '0;
    else if (send_read) send_k_r <= send_k_r + 1'b1;
    if (send_read) read_zero_r <= (32'(send_k_r) >= 32'(count_r));
    if (buf_push) buf_data_r[buf_wr_r] <= read_point;
  end

  // the job and path valids are low in every reset clock, because the synchronous reset clears
  // their flops only at the end of the first
  assign o_job_valid  = i_rst_n && job_valid;
  assign o_job_data   = buf_data_r[buf_rd_r];
  assign o_job_narrow = narrow_r;

  // result points are written in place of the job
  logic [BIN_W-1:0] recv_n_r;
  logic recv_take;
  logic nonzero_r;
  logic recv_zero_end;

  assign o_prof_ready = i_rst_n;
  assign recv_take = (state_r == PROF_RECEIVE) && i_prof_valid;
  assign recv_zero_end = recv_take && i_prof_last && !nonzero_r && (i_prof_data == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == PROF_SEND) begin
      recv_n_r  <= '0;
      nonzero_r <= 1'b0;
    end else if (recv_take) begin
      recv_n_r  <= recv_n_r + 1'b1;
      nonzero_r <= nonzero_r || (i_prof_data != '0);
    end
  end

  // scan reads
  logic [BIN_W-1:0] scan_n_r;
  logic scan_read;
  assign scan_read = (state_r == PROF_SCAN) && (scan_n_r != size_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == PROF_LIMIT) scan_n_r <= '0;
    else if (scan_read) scan_n_r <= scan_n_r + 1'b1;
  end

  always_comb begin
    ram_ce = col_write || send_read || recv_take || scan_read;
    ram_we = col_write || recv_take;
    ram_addr = AW'(scan_n_r);
    ram_wdata = i_prof_data;
    if (col_write) begin
      ram_addr  = AW'(col_offset);
      ram_wdata = i_col_present ? {FD_W'(i_col_t.re), FD_W'(i_col_t.im)} : '0;
    end else if (send_read) begin
      ram_addr = AW'(send_k_r);
    end else if (recv_take) begin
      ram_addr = AW'(recv_n_r);
    end
  end

  // power pipeline, shared by the receive and the scan
  logic pw_valid_r[3];
  logic pw_last_r[3];
  logic [BIN_W-1:0] pw_bin_r[3];
  zk_cplx_t pw_data_r;
  logic [POWER_W-1:0] square_re_r;
  logic [POWER_W-1:0] square_im_r;
  logic [POWER_W-1:0] power_r;
  logic scan_read_r;
  logic [BIN_W-1:0] scan_bin_r;
  logic scan_last_r;
  logic pw_in;

  assign pw_in = recv_take || scan_read_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_read_r <= 1'b0;
      for (int stage = 0; stage < 3; stage++) pw_valid_r[stage] <= 1'b0;
    end else begin
      scan_read_r   <= scan_read;
      pw_valid_r[0] <= pw_in;
      for (int stage = 1; stage < 3; stage++) pw_valid_r[stage] <= pw_valid_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (scan_read) begin
      scan_bin_r  <= scan_n_r;
      scan_last_r <= (scan_n_r == size_r - 1'b1);
    end
    if (pw_in) begin
      pw_data_r <= recv_take ? i_prof_data : zk_cplx_t'(ram_rdata);
      pw_bin_r[0] <= recv_take ? recv_n_r : scan_bin_r;
      pw_last_r[0] <= recv_take ? i_prof_last : scan_last_r;
    end
    for (int stage = 1; stage < 3; stage++) begin
      if (pw_valid_r[stage-1]) begin
        pw_bin_r[stage]  <= pw_bin_r[stage-1];
        pw_last_r[stage] <= pw_last_r[stage-1];
      end
    end
    if (pw_valid_r[0]) begin
      square_re_r <= unsigned'(POWER_W'(pw_data_r.re) * POWER_W'(pw_data_r.re));
      square_im_r <= unsigned'(POWER_W'(pw_data_r.im) * POWER_W'(pw_data_r.im));
    end
    if (pw_valid_r[1]) power_r <= square_re_r + square_im_r;
  end

  // strongest bin, then the limit h Pmax
  logic [POWER_W-1:0] peak_r;
  logic [31:0] limit_high_r;
  logic [31:0] limit_low_r;
  logic [LIMIT_W-1:0] limit_r;
  logic [1:0] limit_step_r;
  logic receive_end;

  assign receive_end = (state_r == PROF_RECEIVE) && pw_valid_r[2] && pw_last_r[2];

  always_ff @(posedge i_clk) begin
    if (state_r == PROF_SEND) begin
      peak_r <= '0;
    end else if (state_r == PROF_RECEIVE && pw_valid_r[2] && power_r > peak_r) begin
      peak_r <= power_r;
    end
    if (state_r == PROF_LIMIT && limit_step_r == 2'd0) begin
      limit_high_r <= 32'(i_threshold) * 32'(peak_r[POWER_W-1:16]);
      limit_low_r  <= 32'(i_threshold) * 32'(peak_r[15:0]);
    end
    if (state_r == PROF_LIMIT && limit_step_r == 2'd1) begin
      limit_r <= (LIMIT_W'(limit_high_r) << 16) + LIMIT_W'(limit_low_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r != PROF_LIMIT) limit_step_r <= '0;
    else limit_step_r <= limit_step_r + 1'b1;
  end

  // survivors and the span of the paths
  logic survive_r;
  logic survive_valid_r;
  logic survive_last_r;
  logic [BIN_W-1:0] survive_bin_r;
  logic scan_end;
  logic [BIN_W-1:0] ref_bin_r;
  logic signed [POS_W-1:0] best_first;
  logic [BIN_W-1:0] best_span;

  assign scan_end = (state_r == PROF_SCAN) && survive_valid_r && survive_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      survive_valid_r <= 1'b0;
    end else begin
      survive_valid_r <= (state_r == PROF_SCAN) && pw_valid_r[2];
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == PROF_SCAN && pw_valid_r[2]) begin
      survive_r <= ({power_r, 16'h0000} >= limit_r);
      survive_bin_r <= pw_bin_r[2];
      survive_last_r <= pw_last_r[2];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_bin_r <= '0;
    end else if (i_capture) begin
      ref_bin_r <= BIN_W'(((pruned_job ? unsigned'(3 << JOB_LOG2_PRUNED) :
          unsigned'(3 << JOB_LOG2_WHOLE)) << i_mode_shift) >>
                          ({2'b00, i_gi} + 4'(unsigned'(GI_SHIFT_BASE))));
    end
  end

  // the span restarts at the capture too, so the last job's result never meets the new job's
  // size and reference bin
  zk_chest_span #(
      .BIN_W(BIN_W)
  ) u_span (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_size   (size_r),
      .i_ref_bin(ref_bin_r),
      .i_clear  ((state_r == PROF_LIMIT) || i_capture),
      .i_valid  (survive_valid_r && survive_r),
      .i_bin    (survive_bin_r),
      .i_wrap   ((state_r == PROF_SPAN) && (span_step_r == '0)),
      .o_first  (best_first),
      .o_span   (best_span)
  );

  // span, report positions and filter shift, one step a clock
  logic signed [POS_W-1:0] first_r;
  logic signed [POS_W-1:0] last_r;
  logic signed [POS_W+1:0] centre_r;
  logic [DIV_W-1:0] first_num_r;
  logic [DIV_W-1:0] last_num_r;
  logic [2*DIV_W-1:0] first_div_r;
  logic [2*DIV_W-1:0] last_div_r;
  logic [SHIFT_W-1:0] shift_new_r;
  // the shift is taken modulo SHIFTS
  /* verilator lint_off UNUSEDSIGNAL */
  logic [POS_W+1:0] centre_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0] scale_log2;

  assign centre_shifted = $unsigned(
      (centre_r + $signed((POS_W + 2)'(size_r >> 5))) >>> (log2_r - 4'd4)
  );
  assign scale_log2 = narrow_r ? 3'd5 : 3'd2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r != PROF_SPAN) span_step_r <= '0;
    else span_step_r <= span_step_r + 1'b1;
  end

  // the wrap candidate leaves the scoring at step 5
  always_ff @(posedge i_clk) begin
    if (state_r == PROF_SPAN) begin
      case (span_step_r)
        4'd7: begin
          first_r  <= best_first;
          last_r   <= best_first + $signed(POS_W'(best_span));
          centre_r <= ((POS_W + 2)'(best_first) <<< 1) + $signed((POS_W + 2)'(best_span));
        end
        // round(a / 3) = floor((a + 1) / 3), taken on a positive offset so the product floors
        4'd8: begin
          shift_new_r <= SHIFT_W'(centre_shifted);
          first_num_r <= $unsigned((DIV_W'(first_r) <<< scale_log2) + DIV_W'(DIV_OFFSET + 1));
          last_num_r  <= $unsigned((DIV_W'(last_r) <<< scale_log2) + DIV_W'(DIV_OFFSET + 1));
        end
        4'd9: begin
          first_div_r <= (2 * DIV_W)'(first_num_r) * (2 * DIV_W)'(unsigned'(DIV_RECIP));
          last_div_r  <= (2 * DIV_W)'(last_num_r) * (2 * DIV_W)'(unsigned'(DIV_RECIP));
        end
        default: ;
      endcase
    end
  end

  // report, saturated to the report width
  function automatic logic signed [PATH_POS_W-1:0] path_position(input logic [2*DIV_W-1:0] product);
    logic signed [DIV_W-1:0] value;
    value = $signed(DIV_W'(product >> 17)) - DIV_W'(DIV_OFFSET / 3);
    if (value > DIV_W'((1 << (PATH_POS_W - 1)) - 1))
      return PATH_POS_W'((1 << (PATH_POS_W - 1)) - 1);
    if (value < -DIV_W'(1 << (PATH_POS_W - 1))) return PATH_POS_W'(-(1 << (PATH_POS_W - 1)));
    return PATH_POS_W'(value);
  endfunction

  logic path_valid_r;
  logic [SHIFT_W-1:0] shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      path_valid_r <= 1'b0;
      shift_r <= '0;
    end else begin
      path_valid_r <= (state_r == PROF_REPORT);
      if (state_r == PROF_REPORT) shift_r <= shift_new_r;
    end
  end

  assign o_path_valid = i_rst_n && path_valid_r;

  always_ff @(posedge i_clk) begin
    if (state_r == PROF_REPORT) begin
      o_first_path <= path_position(first_div_r);
      o_last_path  <= path_position(last_div_r);
    end
  end

  // job sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= PROF_IDLE;
    end else begin
      case (state_r)
        PROF_IDLE:    if (i_capture) state_r <= PROF_CAPTURE;
        PROF_CAPTURE: if (col_done) state_r <= job_drop ? PROF_IDLE : PROF_SEND;
        PROF_SEND:    if (send_done) state_r <= PROF_RECEIVE;
        PROF_RECEIVE: begin
          if (recv_zero_end) state_r <= PROF_IDLE;
          else if (receive_end) state_r <= PROF_LIMIT;
        end
        PROF_LIMIT:   if (limit_step_r == 2'd2) state_r <= PROF_SCAN;
        PROF_SCAN:    if (scan_end) state_r <= PROF_SPAN;
        PROF_SPAN:    if (span_step_r == 4'd10) state_r <= PROF_REPORT;
        PROF_REPORT:  state_r <= PROF_IDLE;
        default:      state_r <= PROF_IDLE;
      endcase
    end
  end

  assign o_idle = (state_r == PROF_IDLE);
  assign o_capturing = (state_r == PROF_CAPTURE);
  assign o_shift = shift_r;
  assign o_busy = (state_r != PROF_IDLE) || o_path_valid;

`ifndef SYNTHESIS
  logic [BIN_W-1:0] job_sent_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_capture) job_sent_r <= '0;
    else if (buf_pop) job_sent_r <= job_sent_r + 1'b1;
  end

  a_buffer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) buf_count_r <= 2'd2);
  a_job_only_in_send :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid |-> state_r == PROF_SEND);
  a_job_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_sent_r <= size_r);
  a_result_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      recv_take |-> (i_prof_last == (recv_n_r == size_r - 1'b1)));
  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && !i_job_ready |=> o_job_valid && $stable(
      o_job_data
  ));
  a_capture_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_capture |-> state_r == PROF_IDLE);
  a_one_ram_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {col_write, send_read, recv_take, scan_read}
  ));
`endif

endmodule
