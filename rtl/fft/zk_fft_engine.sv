module zk_fft_engine
  import zk_fft_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_start,
    input  logic                          i_in_place,
    input  zk_fft_log2_t                  i_log2,
    input  logic         [FFT_BITS_W-1:0] i_bits,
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

  localparam int COUNT_W = FFT_ADDR_W;
  localparam int ANGLE_W = FFT_CIRCLE_W;
  localparam int JOINT_W = ANGLE_W - 2;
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
  zk_fft_addr_t mask_r;
  zk_fft_addr_t span_bit_r;
  logic [FFT_LOG2_W-1:0] joint_shift_r;
  logic [COUNT_W-1:0] read_count_r;
  logic [COUNT_W-1:0] write_count_r;
  logic [COUNT_W-1:0] last_count;
  logic [2:0] phase_r;
  logic issue;
  logic last_issue;
  logic pipe_busy;
  logic active;

  assign active = (state_r != ENGINE_IDLE);
  assign last_count = ~({COUNT_W{1'b1}} << log2_r);

  // butterfly order addresses
  function automatic zk_fft_addr_t pass_addr(
      input logic [COUNT_W-1:0] count, input zk_fft_addr_t mask, input zk_fft_addr_t span_bit);
    zk_fft_addr_t group;
    zk_fft_addr_t position;
    group = zk_fft_addr_t'(count >> 2);
    position = (count[0] ? span_bit : '0) | (count[1] ? (span_bit << 1) : '0);
    return ((group & ~mask) << 2) | position | (group & mask);
  endfunction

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
      exp_r <= '0;
    end else if (state_r == ENGINE_SETUP) begin
      radix2_r <= radix2_nxt;
      span_r <= span_nxt;
      shift_r <= shift_nxt;
      exp_r <= exp_r + $signed({3'b000, shift_nxt}) - UNIT_SHIFT_EXP;
      mask_r <= zk_fft_addr_t'((1 << span_nxt) - 1);
      span_bit_r <= zk_fft_addr_t'(1 << span_nxt);
      joint_shift_r <= 4'd11 - span_nxt;
    end
  end

  // read issue
  assign issue = (state_r == ENGINE_READ) && (!in_place_r || !phase_r[2]);
  assign last_issue = issue && (read_count_r == last_count);

  always_ff @(posedge i_clk) begin
    if (state_r == ENGINE_SETUP) begin
      read_count_r <= '0;
      phase_r <= '0;
    end else if (state_r == ENGINE_READ) begin
      phase_r <= phase_r + 3'd1;
      if (issue) begin
        read_count_r <= read_count_r + 1'b1;
      end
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

  assign joint_group = JOINT_W'(zk_fft_addr_t'(read_count_r >> 2) & mask_r) << joint_shift_r;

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
      rd_addr_r <= pass_addr(read_count_r, mask_r, span_bit_r);
      rd_k_r <= read_count_r[1:0];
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_count_r <= '0;
    end else if (state_r == ENGINE_SETUP) begin
      write_count_r <= '0;
    end else if (butterfly_valid) begin
      write_count_r <= write_count_r + 1'b1;
    end
  end

  assign o_wr_addr = pass_addr(write_count_r, mask_r, span_bit_r);


  always_ff @(posedge i_clk) begin
    if ((state_r == ENGINE_IDLE) && i_start) begin
      bits_r <= i_bits;
    end else if (state_r == ENGINE_SETUP) begin
      bits_r <= '0;
    end else if (butterfly_valid) begin
      bits_r <= bits_r | word_bits(butterfly_data.re) | word_bits(butterfly_data.im);
    end
  end

  assign o_rd_en = rd_en_r;
  assign o_rd_addr = rd_addr_r;
  assign o_rd_buf = in_place_r ? 1'b0 : pass_odd_r;
  assign o_wr_en = butterfly_valid;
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
      ((state_r == ENGINE_DRAIN) && !pipe_busy) |-> (write_count_r == read_count_r));
  a_in_place_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_place_r |-> !(o_rd_en && o_wr_en));
`endif

endmodule
