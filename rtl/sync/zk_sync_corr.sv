module zk_sync_corr
  import zk_build_pkg::*;
  import zk_pkg::*;
  import zk_sync_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_test_mode,
    input  logic                       i_valid,
    input  zk_sample_t                 i_sample,
    input  logic         [        3:0] i_n_log2,
    input  logic         [        3:0] i_g_log2,
    input  logic                       i_restart,
    output logic                       o_valid,
    output zk_sample_t                 o_sample,
    output zk_sync_sum_t               o_sum,
    output logic         [  SUM_W-1:0] o_mag,
    output logic         [POWER_W-1:0] o_power,
    output logic                       o_full,
    output logic                       o_counted,
    output logic                       o_busy,
    output logic                       o_active
);

  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_W = 2;
  localparam int STEP_W = 4;
  localparam int COUNT_W = PROD_LOG2 + 1;
  localparam int DELAY_W = 2 * Q_W;
  localparam int PRODUCT_RAM_W = 2 * PROD_W;
  localparam logic signed [PROD_W:0] PROD_MAX = (PROD_W + 1)'(32767);
  localparam logic signed [PROD_W:0] PROD_MIN = -(PROD_W + 1)'(32768);

  typedef enum logic [STEP_W-1:0] {
    STEP_POP      = 4'd0,
    STEP_DELAY_WR = 4'd1,
    STEP_MULTIPLY = 4'd2,
    STEP_PRODUCT  = 4'd3,
    STEP_PROD_WR  = 4'd4,
    STEP_SUBTRACT = 4'd5,
    STEP_ABS      = 4'd6,
    STEP_MAG      = 4'd7,
    STEP_RESULT   = 4'd8,
    STEP_LAST     = 4'(SLOT_CLOCKS - 1)
  } zk_corr_step_e;

  // recovered sample fifo
  zk_sample_t fifo_r[FIFO_DEPTH];
  logic [FIFO_W-1:0] fifo_wr_r;
  logic [FIFO_W-1:0] fifo_rd_r;
  logic [FIFO_W:0] fifo_count_r;
  logic pop;

  logic busy_r;
  zk_corr_step_e step_r;
  zk_sample_t sample_r;
  logic signed [Q_W-1:0] q_i_r;
  logic signed [Q_W-1:0] q_q_r;
  logic signed [Q_W-1:0] q_i;
  logic signed [Q_W-1:0] q_q;
  logic signed [Q_W-1:0] e_i_r;
  logic signed [Q_W-1:0] e_q_r;
  logic [DELAY_LOG2-1:0] index_r;
  logic [DELAY_LOG2-1:0] delay_mask;
  logic [DELAY_LOG2-1:0] delay_n;
  logic [PROD_LOG2-1:0] prod_g;
  logic full_r;
  logic [COUNT_W-1:0] count_r;
  logic counted;
  logic restart_r;

  logic delay_ce;
  logic delay_we;
  logic [DELAY_LOG2-1:0] delay_addr;
  logic [DELAY_W-1:0] delay_rdata;
  logic prod_ce;
  logic prod_we;
  logic [PROD_LOG2-1:0] prod_addr;
  logic [PRODUCT_RAM_W-1:0] prod_rdata;

  logic signed [2*Q_W-1:0] mul_ii_r;
  logic signed [2*Q_W-1:0] mul_qq_r;
  logic signed [2*Q_W-1:0] mul_qi_r;
  logic signed [2*Q_W-1:0] mul_iq_r;
  logic signed [2*Q_W-1:0] pow_i_r;
  logic signed [2*Q_W-1:0] pow_q_r;
  logic signed [PROD_W:0] prod_re;
  logic signed [PROD_W:0] prod_im;
  logic signed [PROD_W-1:0] p_re_r;
  logic signed [PROD_W-1:0] p_im_r;
  logic signed [PROD_W-1:0] old_re_r;
  logic signed [PROD_W-1:0] old_im_r;
  zk_sync_sum_t sum_r;
  zk_sync_sum_t part_r;
  logic [SUM_W-1:0] abs_re_r;
  logic [SUM_W-1:0] abs_im_r;

  // step registers, each clocked only in its own step of the slot
  logic fifo_clk;
  logic pop_clk;
  logic delay_step_clk;
  logic multiply_clk;
  logic product_clk;
  logic sum_clk;
  logic abs_clk;
  logic mag_clk;
  logic [7:0] step_enable;

  assign step_enable = {
    busy_r && step_r == STEP_MAG,
    busy_r && step_r == STEP_ABS,
    !i_rst_n || (busy_r && (step_r == STEP_PROD_WR || step_r == STEP_SUBTRACT)),
    busy_r && step_r == STEP_PRODUCT,
    busy_r && step_r == STEP_MULTIPLY,
    busy_r && step_r == STEP_DELAY_WR,
    pop,
    i_valid
  };

  zk_cg u_fifo_cg (
      .i_clk        (i_clk),
      .i_enable     (step_enable[0]),
      .i_test_enable(i_test_mode),
      .o_clk        (fifo_clk)
  );

  zk_cg u_pop_cg (
      .i_clk        (i_clk),
      .i_enable     (step_enable[1]),
      .i_test_enable(i_test_mode),
      .o_clk        (pop_clk)
  );

  zk_cg u_delay_step_cg (
      .i_clk        (i_clk),
      .i_enable     (step_enable[2]),
      .i_test_enable(i_test_mode),
      .o_clk        (delay_step_clk)
  );

  zk_cg u_multiply_cg (
      .i_clk        (i_clk),
      .i_enable     (step_enable[3]),
      .i_test_enable(i_test_mode),
      .o_clk        (multiply_clk)
  );

  zk_cg u_product_cg (
      .i_clk        (i_clk),
      .i_enable     (step_enable[4]),
      .i_test_enable(i_test_mode),
      .o_clk        (product_clk)
  );

  zk_cg u_sum_cg (
      .i_clk        (i_clk),
      .i_enable     (step_enable[5]),
      .i_test_enable(i_test_mode),
      .o_clk        (sum_clk)
  );

  zk_cg u_abs_cg (
      .i_clk        (i_clk),
      .i_enable     (step_enable[6]),
      .i_test_enable(i_test_mode),
      .o_clk        (abs_clk)
  );

  zk_cg u_mag_cg (
      .i_clk        (i_clk),
      .i_enable     (step_enable[7]),
      .i_test_enable(i_test_mode),
      .o_clk        (mag_clk)
  );

  // quantize to 8 bits
  function automatic logic signed [Q_W-1:0] quantize(input logic signed [SAMPLE_W-1:0] value);
    logic signed [SAMPLE_W:0] rounded;
    logic signed [Q_W-1:0] result;
    rounded = ((SAMPLE_W + 1)'(value) + (SAMPLE_W + 1)'(8)) >>> 4;
    if (rounded > (SAMPLE_W + 1)'(127)) begin
      result = 8'sd127;
    end else begin
      result = $signed(rounded[Q_W-1:0]);
    end
    return result;
  endfunction

  assign pop = !busy_r && (fifo_count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_wr_r    <= '0;
      fifo_rd_r    <= '0;
      fifo_count_r <= '0;
    end else begin
      if (i_valid) begin
        fifo_wr_r <= fifo_wr_r + FIFO_W'(1'b1);
      end
      if (pop) begin
        fifo_rd_r <= fifo_rd_r + FIFO_W'(1'b1);
      end
      fifo_count_r <= fifo_count_r + (FIFO_W + 1)'(i_valid) - (FIFO_W + 1)'(pop);
    end
  end

  always_ff @(posedge fifo_clk) begin
    if (i_valid) begin
      fifo_r[fifo_wr_r] <= i_sample;
    end
  end

  // slot sequencer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      step_r <= STEP_POP;
    end else if (pop) begin
      busy_r <= 1'b1;
      step_r <= STEP_DELAY_WR;
    end else if (busy_r) begin
      if (step_r == STEP_LAST) begin
        busy_r <= 1'b0;
        step_r <= STEP_POP;
      end else begin
        step_r <= zk_corr_step_e'(STEP_W'(step_r) + STEP_W'(1'b1));
      end
    end
  end

  assign q_i = quantize(fifo_r[fifo_rd_r].i);
  assign q_q = quantize(fifo_r[fifo_rd_r].q);
  always_ff @(posedge pop_clk) begin
    if (pop) begin
      sample_r <= fifo_r[fifo_rd_r];
      q_i_r    <= q_i;
      q_q_r    <= q_q;
    end
  end

  // sample index and hypothesis sample count
  assign delay_mask = DELAY_LOG2'((32'd1 << i_n_log2) - 32'd1);
  assign delay_n = delay_mask + DELAY_LOG2'(1'b1);
  assign prod_g = PROD_LOG2'(32'd1 << i_g_log2);
  assign counted = count_r >= (COUNT_W'(1'b1) << i_g_log2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r   <= '0;
      full_r    <= 1'b0;
      count_r   <= '0;
      restart_r <= 1'b1;
    end else begin
      if (i_restart) begin
        restart_r <= 1'b1;
      end
      if (busy_r && step_r == STEP_LAST) begin
        index_r <= index_r + DELAY_LOG2'(1'b1);
        if (index_r == '1) begin
          full_r <= 1'b1;
        end
      end
      if (pop && (restart_r || i_restart)) begin
        count_r   <= '0;
        restart_r <= 1'b0;
      end else if (busy_r && step_r == STEP_LAST && full_r && !counted) begin
        count_r <= count_r + COUNT_W'(1'b1);
      end
    end
  end

  // delay line, read q[s - N] then write q[s]
  always_comb begin
    delay_ce   = 1'b0;
    delay_we   = 1'b0;
    delay_addr = index_r;
    if (pop) begin
      delay_ce   = 1'b1;
      delay_addr = index_r - delay_n;
    end else if (busy_r && step_r == STEP_DELAY_WR) begin
      delay_ce = 1'b1;
      delay_we = 1'b1;
    end
  end

  zk_spram #(
      .DEPTH(DELAY_DEPTH),
      .WIDTH(DELAY_W)
  ) u_delay (
      .i_clk  (i_clk),
      .i_test_mode(i_test_mode),
      .i_ce   (delay_ce),
      .i_we   (delay_we),
      .i_addr (delay_addr),
      .i_wdata({q_i_r, q_q_r}),
      .o_rdata(delay_rdata),
      .i_sleep(1'b0)
  );

  always_ff @(posedge delay_step_clk) begin
    if (busy_r && step_r == STEP_DELAY_WR) begin
      e_i_r <= $signed(delay_rdata[DELAY_W-1-:Q_W]);
      e_q_r <= $signed(delay_rdata[Q_W-1:0]);
    end
  end

  // conjugate product and power
  always_ff @(posedge multiply_clk) begin
    if (busy_r && step_r == STEP_MULTIPLY) begin
      mul_ii_r <= q_i_r * e_i_r;
      mul_qq_r <= q_q_r * e_q_r;
      mul_qi_r <= q_q_r * e_i_r;
      mul_iq_r <= q_i_r * e_q_r;
      pow_i_r  <= q_i_r * q_i_r;
      pow_q_r  <= q_q_r * q_q_r;
    end
  end

  assign prod_re = (PROD_W + 1)'(mul_ii_r) + (PROD_W + 1)'(mul_qq_r);
  assign prod_im = (PROD_W + 1)'(mul_qi_r) - (PROD_W + 1)'(mul_iq_r);

  always_ff @(posedge product_clk) begin
    if (busy_r && step_r == STEP_PRODUCT) begin
      p_re_r <= (prod_re > PROD_MAX) ? PROD_W'(PROD_MAX) :
          (prod_re < PROD_MIN) ? PROD_W'(PROD_MIN) : PROD_W'(prod_re);
      p_im_r <= (prod_im > PROD_MAX) ? PROD_W'(PROD_MAX) :
          (prod_im < PROD_MIN) ? PROD_W'(PROD_MIN) : PROD_W'(prod_im);
      o_power <= $unsigned(pow_i_r) + $unsigned(pow_q_r);
      old_re_r <= $signed(prod_rdata[PRODUCT_RAM_W-1-:PROD_W]);
      old_im_r <= $signed(prod_rdata[PROD_W-1:0]);
    end
  end

  // product ram, read p[s - G] then write p[s]
  always_comb begin
    prod_ce   = 1'b0;
    prod_we   = 1'b0;
    prod_addr = index_r[PROD_LOG2-1:0];
    if (busy_r && step_r == STEP_MULTIPLY) begin
      prod_ce   = 1'b1;
      prod_addr = index_r[PROD_LOG2-1:0] - prod_g;
    end else if (busy_r && step_r == STEP_PROD_WR) begin
      prod_ce = 1'b1;
      prod_we = 1'b1;
    end
  end

  zk_spram #(
      .DEPTH(PROD_DEPTH),
      .WIDTH(PRODUCT_RAM_W)
  ) u_product (
      .i_clk  (i_clk),
      .i_test_mode(i_test_mode),
      .i_ce   (prod_ce),
      .i_we   (prod_we),
      .i_addr (prod_addr),
      .i_wdata({p_re_r, p_im_r}),
      .o_rdata(prod_rdata),
      .i_sleep(1'b0)
  );

  // moving sum over G products
  always_ff @(posedge sum_clk) begin
    if (!i_rst_n) begin
      sum_r <= '0;
    end else if (busy_r && step_r == STEP_PROD_WR) begin
      if (count_r == '0) begin
        part_r.re <= SUM_W'(p_re_r);
        part_r.im <= SUM_W'(p_im_r);
      end else begin
        part_r.re <= sum_r.re + SUM_W'(p_re_r);
        part_r.im <= sum_r.im + SUM_W'(p_im_r);
      end
    end else if (busy_r && step_r == STEP_SUBTRACT) begin
      if (counted) begin
        sum_r.re <= part_r.re - SUM_W'(old_re_r);
        sum_r.im <= part_r.im - SUM_W'(old_im_r);
      end else begin
        sum_r <= part_r;
      end
    end
  end

  // magnitude estimate
  always_ff @(posedge abs_clk) begin
    if (busy_r && step_r == STEP_ABS) begin
      abs_re_r <= $unsigned(sum_r.re[SUM_W-1] ? -sum_r.re : sum_r.re);
      abs_im_r <= $unsigned(sum_r.im[SUM_W-1] ? -sum_r.im : sum_r.im);
    end
  end

  always_ff @(posedge mag_clk) begin
    if (busy_r && step_r == STEP_MAG) begin
      o_mag <= (abs_re_r > abs_im_r) ? abs_re_r + (abs_im_r >> 1) : abs_im_r + (abs_re_r >> 1);
      o_sum <= sum_r;
      o_sample <= sample_r;
      o_full <= full_r;
      o_counted <= counted;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= busy_r && step_r == STEP_MAG;
    end
  end

  assign o_busy = busy_r;
  assign o_active = (fifo_count_r != '0) || busy_r || o_valid;

`ifndef SYNTHESIS
  a_fifo_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (fifo_count_r < (FIFO_W + 1)'(unsigned'(FIFO_DEPTH))));
`endif

endmodule
