module zk_sync_loops
  import zk_sync_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_clear,
    input  logic                       i_lock,
    input  logic        [         3:0] i_n_log2,
    input  logic                       i_angle_valid,
    input  logic signed [ ANGLE_W-1:0] i_angle,
    input  logic                       i_offset_valid,
    input  logic signed [OFFSET_W-1:0] i_offset,
    input  logic                       i_cfo_valid,
    input  logic signed [CFO_IN_W-1:0] i_cfo,
    input  logic                       i_sfo_valid,
    input  logic signed [SFO_IN_W-1:0] i_sfo,
    output logic signed [  FREQ_W-1:0] o_freq,
    output logic signed [ RATIO_W-1:0] o_ratio,
    output logic                       o_busy
);

  localparam int WIDE_W = FREQ_W + 4;
  localparam logic signed [WIDE_W-1:0] WORD_MAX = WIDE_W'((1 << (FREQ_W - 1)) - 1);
  localparam logic signed [WIDE_W-1:0] WORD_MIN = -WIDE_W'(1 << (FREQ_W - 1));

  logic take_angle;
  logic take_offset;
  logic take_cfo;
  logic take_sfo;
  logic signed [WIDE_W-1:0] angle_term;
  logic signed [WIDE_W-1:0] offset_term;
  logic signed [WIDE_W-1:0] cfo_term;
  logic signed [WIDE_W-1:0] sfo_term;
  logic signed [WIDE_W-1:0] freq_step_r;
  logic signed [WIDE_W-1:0] ratio_step_r;
  logic freq_update_r;
  logic ratio_update_r;
  logic freq_apply_r;
  logic ratio_apply_r;
  logic signed [FREQ_W-1:0] freq_int_r;
  logic signed [FREQ_W-1:0] freq_prop_r;
  logic signed [RATIO_W-1:0] ratio_int_r;
  logic signed [RATIO_W-1:0] ratio_prop_r;

  function automatic logic signed [FREQ_W-1:0] sat24(input logic signed [WIDE_W-1:0] value);
    logic signed [FREQ_W-1:0] result;
    if (value > WORD_MAX) begin
      result = FREQ_W'(WORD_MAX);
    end else if (value < WORD_MIN) begin
      result = FREQ_W'(WORD_MIN);
    end else begin
      result = $signed(value[FREQ_W-1:0]);
    end
    return result;
  endfunction

  assign take_angle = i_angle_valid && i_lock;
  assign take_offset = i_offset_valid && i_lock;
  assign take_cfo = i_cfo_valid && i_lock;
  assign take_sfo = i_sfo_valid && i_lock;

  // loop inputs in units of the words
  assign angle_term = take_angle ?
      ((WIDE_W'(i_angle) <<< 8) + (WIDE_W'(1) <<< (i_n_log2 - 4'd1))) >>> i_n_log2 : $signed(
      WIDE_W'(0)
  );
  assign offset_term = take_offset ? WIDE_W'(i_offset) <<< (5'd24 - 5'(i_n_log2)) : $signed(
      WIDE_W'(0)
  );
  assign cfo_term = take_cfo ? WIDE_W'(i_cfo) >>> CFO_KI_SHIFT : $signed(WIDE_W'(0));
  assign sfo_term = take_sfo ? WIDE_W'(i_sfo) >>> SFO_KI_SHIFT : $signed(WIDE_W'(0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      freq_update_r  <= 1'b0;
      ratio_update_r <= 1'b0;
      freq_apply_r   <= 1'b0;
      ratio_apply_r  <= 1'b0;
    end else begin
      freq_update_r  <= take_angle || take_offset || take_cfo;
      ratio_update_r <= take_sfo;
      freq_apply_r   <= freq_update_r;
      ratio_apply_r  <= ratio_update_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_angle || take_offset || take_cfo) begin
      freq_step_r <= angle_term + offset_term + cfo_term;
    end
    if (take_sfo) begin
      ratio_step_r <= sfo_term;
    end
  end

  // integrators and proportional terms
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      freq_int_r   <= '0;
      freq_prop_r  <= '0;
      ratio_int_r  <= '0;
      ratio_prop_r <= '0;
    end else begin
      if (freq_update_r) begin
        freq_int_r <= sat24(WIDE_W'(freq_int_r) + freq_step_r);
      end
      if (take_cfo) begin
        freq_prop_r <= FREQ_W'(WIDE_W'(i_cfo) >>> CFO_KP_SHIFT);
      end
      if (ratio_update_r) begin
        ratio_int_r <= sat24(WIDE_W'(ratio_int_r) + ratio_step_r);
      end
      if (take_sfo) begin
        ratio_prop_r <= RATIO_W'(WIDE_W'(i_sfo) >>> SFO_KP_SHIFT);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_freq  <= '0;
      o_ratio <= '0;
    end else begin
      if (freq_apply_r) begin
        o_freq <= sat24(WIDE_W'(freq_int_r) + WIDE_W'(freq_prop_r));
      end
      if (ratio_apply_r) begin
        o_ratio <= sat24(WIDE_W'(ratio_int_r) + WIDE_W'(ratio_prop_r));
      end
    end
  end

  assign o_busy = freq_update_r || ratio_update_r || freq_apply_r || ratio_apply_r;

endmodule
