module zk_fft_engine
  import zk_fft_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_start,
    input  logic                          i_in_place,
    input  zk_fft_log2_t                  i_log2,
    input  logic         [FFT_BITS_W-1:0] i_bits,
    input  logic                          i_prune,
    input  zk_fft_addr_t                  i_first,
    input  zk_fft_addr_t                  i_last_offset,
    output logic                          o_rd_en,
    output zk_fft_addr_t                  o_rd_addr,
    output logic                          o_rd_buf,
    input  zk_fft_word_t                  i_rd_data,
    output logic                          o_wr_en,
    output zk_fft_addr_t                  o_wr_addr,
    output logic                          o_wr_buf,
    output zk_fft_word_t                  o_wr_data,
    output logic                          o_done,
    output zk_fft_exp_t                   o_exp,
    output logic                          o_result_buf,
    output logic                          o_busy
);

  localparam int ANGLE_W = FFT_CIRCLE_W;
  localparam int JOINT_W = FFT_JOINT_W;
  localparam zk_fft_exp_t UNIT_SHIFT_EXP = 8'sd14;

  typedef enum logic [1:0] {
    ENGINE_IDLE,
    ENGINE_SETUP,
    ENGINE_READ,
    ENGINE_DRAIN
  } engine_state_e;

  engine_state_e state_r;
  logic in_place_r;
  zk_fft_log2_t log2_r;
  logic [FFT_LOG2_W-1:0] span_r;
  logic radix2_r;
  logic last_pass_r;
  logic pass_odd_r;
  logic [FFT_SHIFT_W-1:0] shift_r;
  zk_fft_exp_t exp_r;
  logic [FFT_BITS_W-1:0] bits_r;
  logic prune_r;
  zk_fft_addr_t first_r;
  zk_fft_addr_t last_offset_r;
  logic [FFT_LOG2_W-1:0] joint_shift_r;
  logic [2:0] phase_r;
  logic issue;
  logic last_issue;
  logic pipe_busy;
  logic active;

  assign active = (state_r != ENGINE_IDLE);

  // pass setup
  logic [FFT_SHIFT_W-1:0] block_bits;
  logic [FFT_SHIFT_W-1:0] shift_nxt;
  logic radix2_nxt;
  logic [FFT_LOG2_W-1:0] span_nxt;
  logic last_pass_nxt;

  always_comb begin
    block_bits = '0;
    for (int bit_index = 0; bit_index < FFT_BITS_W; bit_index++) begin
      if (bits_r[bit_index]) begin
        block_bits = FFT_SHIFT_W'(unsigned'(bit_index + 1));
      end
    end
  end

  assign shift_nxt = radix2_nxt ? block_bits : block_bits + 5'd2;

  // setup follows a drain, so span_r holds the span of the pass before
  logic first_pass_r;
  always_comb begin
    if (first_pass_r) begin
      radix2_nxt = 1'b0;
      span_nxt   = log2_r - 4'd2;
    end else if (span_r == 4'd1) begin
      radix2_nxt = 1'b1;
      span_nxt   = '0;
    end else begin
      radix2_nxt = 1'b0;
      span_nxt   = span_r - 4'd2;
    end
    last_pass_nxt = radix2_nxt || (span_nxt == '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ENGINE_IDLE;
      first_pass_r <= 1'b0;
      pass_odd_r <= 1'b0;
      last_pass_r <= 1'b0;
    end else begin
      case (state_r)
        ENGINE_IDLE: begin
          if (i_start) begin
            state_r <= ENGINE_SETUP;
            first_pass_r <= 1'b1;
            pass_odd_r <= 1'b1;
          end
        end
        ENGINE_SETUP: begin
          state_r <= ENGINE_READ;
          first_pass_r <= 1'b0;
          pass_odd_r <= !pass_odd_r;
          last_pass_r <= last_pass_nxt;
        end
        ENGINE_READ: begin
          if (last_issue) begin
            state_r <= ENGINE_DRAIN;
          end
        end
        ENGINE_DRAIN: begin
          if (!pipe_busy) begin
            state_r <= last_pass_r ? ENGINE_IDLE : ENGINE_SETUP;
          end
        end
        default: begin
          if (!pipe_busy) begin
            state_r <= last_pass_r ? ENGINE_IDLE : ENGINE_SETUP;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if ((state_r == ENGINE_IDLE) && i_start) begin
      in_place_r <= i_in_place;
      log2_r <= i_log2;
      prune_r <= i_prune;
      first_r <= i_first;
      last_offset_r <= i_last_offset;
      exp_r <= '0;
    end else if (state_r == ENGINE_SETUP) begin
      radix2_r <= radix2_nxt;
      span_r <= span_nxt;
      shift_r <= shift_nxt;
      exp_r <= exp_r + $signed({3'b000, shift_nxt}) - UNIT_SHIFT_EXP;
      joint_shift_r <= 4'd11 - span_nxt;
    end
  end

  // read issue
  zk_fft_addr_t read_addr;
  logic [1:0] read_k;
  logic [JOINT_W-1:0] read_j;
  logic read_last;
  zk_fft_addr_t read_count;
  // every point a butterfly needs is read, whether or not its own output is kept
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *) logic read_keep;
  /* verilator lint_on UNUSEDSIGNAL */

  zk_fft_order u_read_order (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (state_r == ENGINE_SETUP),
      .i_step       (issue),
      .i_log2       (log2_r),
      .i_radix2     (radix2_nxt),
      .i_span       (span_nxt),
      .i_prune      (prune_r),
      .i_first      (first_r),
      .i_last_offset(last_offset_r),
      .o_addr       (read_addr),
      .o_k          (read_k),
      .o_j          (read_j),
      .o_keep       (read_keep),
      .o_last       (read_last),
      .o_count      (read_count)
  );

  assign issue = (state_r == ENGINE_READ) && (!in_place_r || !phase_r[2]);
  assign last_issue = issue && read_last;

  always_ff @(posedge i_clk) begin
    if (state_r == ENGINE_SETUP) begin
      phase_r <= '0;
    end else if (state_r == ENGINE_READ) begin
      phase_r <= phase_r + 3'd1;
    end
  end

  // read port and twiddle angle
  logic rd_en_r;
  zk_fft_addr_t rd_addr_r;
  logic [1:0] rd_k_r;
  logic [JOINT_W-1:0] joint_r;
  logic [ANGLE_W-1:0] angle_r[4];
  logic rd_valid_r;
  logic data_valid_r;
  logic [1:0] rd_valid_k_r;
  logic [1:0] rd_data_k_r;
  zk_fft_word_t rd_data_r;
  logic [JOINT_W-1:0] joint_group;

  assign joint_group = read_j << joint_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_en_r <= 1'b0;
      rd_valid_r <= 1'b0;
      data_valid_r <= 1'b0;
    end else if (active) begin
      rd_en_r <= issue;
      rd_valid_r <= rd_en_r;
      data_valid_r <= rd_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      rd_addr_r <= read_addr;
      rd_k_r <= read_k;
      joint_r <= joint_group;
    end
  end

  always_ff @(posedge i_clk) begin
    if (active) begin
      case (rd_k_r)
        2'd0: angle_r[0] <= '0;
        2'd1: angle_r[0] <= ANGLE_W'(joint_r);
        2'd2: angle_r[0] <= ANGLE_W'(joint_r) << 1;
        default: angle_r[0] <= ANGLE_W'(joint_r) + (ANGLE_W'(joint_r) << 1);
      endcase
      angle_r[1] <= angle_r[0];
      angle_r[2] <= angle_r[1];
      angle_r[3] <= angle_r[2];
    end
  end

  // register the RAM output before any arithmetic
  always_ff @(posedge i_clk) begin
    if (rd_en_r) begin
      rd_valid_k_r <= rd_k_r;
    end
    if (rd_valid_r) begin
      rd_data_r   <= i_rd_data;
      rd_data_k_r <= rd_valid_k_r;
    end
  end

  // butterfly
  logic signed [FFT_TWIDDLE_W-1:0] twiddle_re;
  logic signed [FFT_TWIDDLE_W-1:0] twiddle_im;
  logic twiddle_en;
  logic butterfly_busy;
  logic butterfly_valid;
  zk_fft_word_t butterfly_data;

  zk_fft_twiddle u_twiddle (
      .i_clk  (i_clk),
      .i_en   (twiddle_en),
      .i_angle(angle_r[3]),
      .o_re   (twiddle_re),
      .o_im   (twiddle_im)
  );

  zk_fft_butterfly u_butterfly (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_radix2    (radix2_r),
      .i_shift     (shift_r),
      .i_valid     (data_valid_r),
      .i_k         (rd_data_k_r),
      .i_data      (rd_data_r),
      .i_twiddle_re(twiddle_re),
      .i_twiddle_im(twiddle_im),
      .o_twiddle_en(twiddle_en),
      .o_busy      (butterfly_busy),
      .o_valid     (butterfly_valid),
      .o_data      (butterfly_data)
  );

  assign pipe_busy = rd_en_r || rd_valid_r || data_valid_r || butterfly_busy;

  // write port and block scaling
  zk_fft_addr_t write_addr;
  logic write_keep;
  zk_fft_addr_t write_count;
  logic write_en;
  // the butterfly's twiddle index travels with the read, so the write order's copy is unused
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *) logic [1:0] write_k;
  (* unused *) logic [JOINT_W-1:0] write_j;
  /* verilator lint_on UNUSEDSIGNAL */
  logic write_last;

  // a pruned pass writes only the outputs that reach the kept bins, and B is measured on those
  zk_fft_order u_write_order (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (state_r == ENGINE_SETUP),
      .i_step       (butterfly_valid),
      .i_log2       (log2_r),
      .i_radix2     (radix2_nxt),
      .i_span       (span_nxt),
      .i_prune      (prune_r),
      .i_first      (first_r),
      .i_last_offset(last_offset_r),
      .o_addr       (write_addr),
      .o_k          (write_k),
      .o_j          (write_j),
      .o_keep       (write_keep),
      .o_last       (write_last),
      .o_count      (write_count)
  );

  assign write_en = butterfly_valid && write_keep;

  always_ff @(posedge i_clk) begin
    if ((state_r == ENGINE_IDLE) && i_start) begin
      bits_r <= i_bits;
    end else if (state_r == ENGINE_SETUP) begin
      bits_r <= '0;
    end else if (write_en) begin
      bits_r <= bits_r | word_bits(butterfly_data.re) | word_bits(butterfly_data.im);
    end
  end

  assign o_rd_en = rd_en_r;
  assign o_rd_addr = rd_addr_r;
  assign o_rd_buf = in_place_r ? 1'b0 : pass_odd_r;
  assign o_wr_en = write_en;
  assign o_wr_addr = write_addr;
  assign o_wr_buf = in_place_r ? 1'b0 : !pass_odd_r;
  assign o_wr_data = butterfly_data;
  assign o_done = (state_r == ENGINE_DRAIN) && !pipe_busy && last_pass_r;
  assign o_exp = exp_r;
  assign o_result_buf = o_wr_buf;
  assign o_busy = active;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == ENGINE_IDLE));
  a_writes_match_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((state_r == ENGINE_DRAIN) && !pipe_busy) |-> (write_count == read_count));
  a_last_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (butterfly_valid && write_last) |=> !butterfly_valid && (state_r == ENGINE_DRAIN));
  a_in_place_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_place_r |-> !(o_rd_en && o_wr_en));
`endif

endmodule
