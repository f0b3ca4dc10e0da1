module zk_sync_farrow
  import zk_pkg::*;
  import zk_sync_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_test_mode,
    input  logic                      i_valid,
    input  zk_sample_t                i_sample,
    input  logic signed [RATIO_W-1:0] i_ratio,
    output logic                      o_valid,
    output zk_sample_t                o_sample,
    output logic                      o_insert,
    output logic                      o_skip,
    output logic                      o_busy
);

  localparam int TIME_W = 34;
  localparam int COEF_W = 16;
  localparam int HORNER_W = 18;
  localparam int MUL_W = HORNER_W + MU_W + 1;
  localparam int STAGES = 8;
  localparam int OUT_W = 18;
  localparam logic [TIME_W-1:0] ONE = TIME_W'(64'h1_0000_0000);
  localparam logic signed [MUL_W-1:0] HALF = MUL_W'(32768);
  localparam logic signed [17:0] SIXTH = 18'sd10923;

  typedef enum logic [1:0] {
    FARROW_IDLE,
    FARROW_COEF,
    FARROW_EMIT_FIRST,
    FARROW_EMIT_SECOND
  } zk_farrow_state_e;

  typedef struct packed {
    logic signed [COEF_W-1:0]   d1;
    logic signed [COEF_W-1:0]   d2;
    logic signed [COEF_W-1:0]   d3;
    logic signed [SAMPLE_W-1:0] x1;
  } zk_farrow_coef_t;

  zk_farrow_state_e state_r;
  logic [TIME_W-1:0] time_r;
  logic [TIME_W-1:0] time_step;
  zk_sample_t [3:0] taps_r;
  zk_farrow_coef_t coef_i_r;
  zk_farrow_coef_t coef_q_r;
  zk_farrow_coef_t coef_i;
  zk_farrow_coef_t coef_q;
  logic emit;
  logic emitted_r;
  logic [STAGES-1:0] valid_r;
  logic [MU_W-1:0] mu_r[STAGES];
  logic signed [MUL_W-1:0] acc_i_r[STAGES];
  logic signed [MUL_W-1:0] acc_q_r[STAGES];
  logic signed [OUT_W-1:0] y_i;
  logic signed [OUT_W-1:0] y_q;

  // coefficients times six
  function automatic zk_farrow_coef_t coefficients(
      input logic signed [SAMPLE_W-1:0] x0, input logic signed [SAMPLE_W-1:0] x1,
      input logic signed [SAMPLE_W-1:0] x2, input logic signed [SAMPLE_W-1:0] x3);
    zk_farrow_coef_t coef;
    coef.d3 = -COEF_W'(x0) + 3 * COEF_W'(x1) - 3 * COEF_W'(x2) + COEF_W'(x3);
    coef.d2 = 3 * COEF_W'(x0) - 6 * COEF_W'(x1) + 3 * COEF_W'(x2);
    coef.d1 = -2 * COEF_W'(x0) - 3 * COEF_W'(x1) + 6 * COEF_W'(x2) - COEF_W'(x3);
    coef.x1 = x1;
    return coef;
  endfunction

  function automatic logic signed [MUL_W-1:0] round16(input logic signed [MUL_W-1:0] value);
    return (value + HALF) >>> MU_W;
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] sat12(input logic signed [OUT_W-1:0] value);
    logic signed [SAMPLE_W-1:0] result;
    if (value > OUT_W'(2047)) begin
      result = 12'sd2047;
    end else if (value < -OUT_W'(2048)) begin
      result = -12'sd2048;
    end else begin
      result = $signed(value[SAMPLE_W-1:0]);
    end
    return result;
  endfunction

  assign coef_i = coefficients(taps_r[0].i, taps_r[1].i, taps_r[2].i, taps_r[3].i);
  assign coef_q = coefficients(taps_r[0].q, taps_r[1].q, taps_r[2].q, taps_r[3].q);
  assign time_step = time_r + ONE + $unsigned(TIME_W'(i_ratio));
  assign emit = (state_r == FARROW_EMIT_FIRST || state_r == FARROW_EMIT_SECOND) && (time_r < ONE);

  // output time control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= FARROW_IDLE;
      time_r    <= ONE;
      taps_r    <= '0;
      emitted_r <= 1'b0;
      o_insert  <= 1'b0;
      o_skip    <= 1'b0;
    end else begin
      o_insert <= 1'b0;
      o_skip   <= 1'b0;
      case (state_r)
        FARROW_IDLE: begin
          if (i_valid) begin
            taps_r[3] <= i_sample;
            taps_r[2:0] <= taps_r[3:1];
            time_r <= time_r - ONE;
            state_r <= FARROW_COEF;
          end
        end
        FARROW_COEF: begin
          state_r <= FARROW_EMIT_FIRST;
        end
        FARROW_EMIT_FIRST: begin
          emitted_r <= emit;
          if (emit) begin
            time_r <= time_step;
          end
          state_r <= FARROW_EMIT_SECOND;
        end
        FARROW_EMIT_SECOND: begin
          if (emit) begin
            time_r <= time_step;
          end
          o_insert <= emit;
          o_skip   <= !emitted_r && !emit;
          state_r  <= FARROW_IDLE;
        end
        default: begin
          state_r <= FARROW_IDLE;
        end
      endcase
    end
  end

  // the coefficients and the Horner pipeline are clocked only when they load
  logic coef_clk;
  logic pipe_clk;

  zk_cg u_coef_cg (
      .i_clk        (i_clk),
      .i_enable     (state_r == FARROW_COEF),
      .i_test_enable(i_test_mode),
      .o_clk        (coef_clk)
  );

  zk_cg u_pipe_cg (
      .i_clk        (i_clk),
      .i_enable     (emit || (valid_r[STAGES-3:0] != '0)),
      .i_test_enable(i_test_mode),
      .o_clk        (pipe_clk)
  );

  always_ff @(posedge coef_clk) begin
    if (state_r == FARROW_COEF) begin
      coef_i_r <= coef_i;
      coef_q_r <= coef_q;
    end
  end

  // horner pipeline, multiplies and adds in alternate stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], emit};
    end
  end

  always_ff @(posedge pipe_clk) begin
    if (emit) begin
      mu_r[0]    <= time_r[31-:MU_W];
      acc_i_r[0] <= MUL_W'(coef_i_r.d3) * MUL_W'($signed({1'b0, time_r[31-:MU_W]}));
      acc_q_r[0] <= MUL_W'(coef_q_r.d3) * MUL_W'($signed({1'b0, time_r[31-:MU_W]}));
    end
    if (valid_r[0]) begin
      mu_r[1]    <= mu_r[0];
      acc_i_r[1] <= round16(acc_i_r[0]) + MUL_W'(coef_i_r.d2);
      acc_q_r[1] <= round16(acc_q_r[0]) + MUL_W'(coef_q_r.d2);
    end
    if (valid_r[1]) begin
      mu_r[2]    <= mu_r[1];
      acc_i_r[2] <= MUL_W'($signed(acc_i_r[1][HORNER_W-1:0])) * MUL_W'($signed({1'b0, mu_r[1]}));
      acc_q_r[2] <= MUL_W'($signed(acc_q_r[1][HORNER_W-1:0])) * MUL_W'($signed({1'b0, mu_r[1]}));
    end
    if (valid_r[2]) begin
      mu_r[3]    <= mu_r[2];
      acc_i_r[3] <= round16(acc_i_r[2]) + MUL_W'(coef_i_r.d1);
      acc_q_r[3] <= round16(acc_q_r[2]) + MUL_W'(coef_q_r.d1);
    end
    if (valid_r[3]) begin
      mu_r[4]    <= mu_r[3];
      acc_i_r[4] <= MUL_W'($signed(acc_i_r[3][HORNER_W-1:0])) * MUL_W'($signed({1'b0, mu_r[3]}));
      acc_q_r[4] <= MUL_W'($signed(acc_q_r[3][HORNER_W-1:0])) * MUL_W'($signed({1'b0, mu_r[3]}));
    end
    if (valid_r[4]) begin
      mu_r[5]    <= mu_r[4];
      acc_i_r[5] <= round16(acc_i_r[4]);
      acc_q_r[5] <= round16(acc_q_r[4]);
    end
    if (valid_r[5]) begin
      mu_r[6]    <= mu_r[5];
      acc_i_r[6] <= MUL_W'($signed(acc_i_r[5][HORNER_W-1:0])) * MUL_W'(SIXTH);
      acc_q_r[6] <= MUL_W'($signed(acc_q_r[5][HORNER_W-1:0])) * MUL_W'(SIXTH);
    end
  end

  assign y_i = OUT_W'(round16(acc_i_r[6])) + OUT_W'(coef_i_r.x1);
  assign y_q = OUT_W'(round16(acc_q_r[6])) + OUT_W'(coef_q_r.x1);

  always_ff @(posedge i_clk) begin
    if (valid_r[6]) begin
      o_sample.i <= sat12(y_i);
      o_sample.q <= sat12(y_q);
    end
  end

  assign o_valid = valid_r[7];
  assign o_busy  = (state_r != FARROW_IDLE) || (valid_r != '0) || o_insert || o_skip;

`ifndef SYNTHESIS
  // the pipeline drains before the next input changes the coefficients
  a_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == FARROW_COEF) |-> (valid_r == '0));
  a_time_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) time_r < 2 * ONE + ONE);
`endif

endmodule
