module zk_chest_span
  import zk_chest_pkg::*;
#(
    parameter  int BIN_W = 12,
    localparam int POS_W = BIN_W + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // job constants
    input logic [BIN_W-1:0] i_size,
    input logic [      3:0] i_log2,
    input logic [BIN_W-1:0] i_ref_bin,

    // surviving bins of the two scans, in bin order
    input logic             i_clear,
    input logic             i_totals,
    input logic             i_valid,
    input logic [BIN_W-1:0] i_bin,
    input logic [     15:0] i_weight,
    input logic             i_wrap,

    // totals of the first scan are in place
    input logic i_prepare,

    output logic signed [POS_W-1:0] o_first,
    output logic        [BIN_W-1:0] o_span
);

  localparam int TOTAL_W = BIN_W + 16;
  localparam int X_W = TOTAL_W + BIN_W + 3;

  // totals of the weights and of bin times weight
  logic [TOTAL_W-1:0] total_r;
  logic [TOTAL_W+BIN_W-1:0] moment_r;

  logic product_valid_r;
  logic [BIN_W+15:0] product_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) product_valid_r <= 1'b0;
    else product_valid_r <= i_totals && i_valid;
    if (i_totals && i_valid) product_r <= (BIN_W + 16)'(i_bin) * (BIN_W + 16)'(i_weight);
  end

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      total_r  <= '0;
      moment_r <= '0;
    end else begin
      if (i_totals && i_valid) total_r <= total_r + TOTAL_W'(i_weight);
      if (product_valid_r) moment_r <= moment_r + (TOTAL_W + BIN_W)'(product_r);
    end
  end

  // constants of the second scan: moment less r total, and M total
  logic signed [X_W-1:0] base_r;
  logic signed [X_W-1:0] full_r;
  logic signed [X_W-1:0] half_r;
  logic signed [X_W-1:0] three_half_r;
  logic [X_W-1:0] ref_total_r;
  logic prepare_r;

  always_ff @(posedge i_clk) begin
    prepare_r <= i_prepare;
    if (i_prepare) begin
      ref_total_r <= X_W'(i_ref_bin) * X_W'(total_r);
      full_r <= $signed(X_W'(total_r) << i_log2);
    end
    if (prepare_r) begin
      base_r <= $signed(X_W'(moment_r)) - $signed(ref_total_r);
      half_r <= full_r >>> 1;
      three_half_r <= full_r + (full_r >>> 1);
    end
  end

  // prefix weight of the survivors before the present one
  logic any_r;
  logic [BIN_W-1:0] first_bin_r;
  logic [BIN_W-1:0] prev_bin_r;
  logic [TOTAL_W-1:0] prefix_r;
  logic cand_in;

  assign cand_in = (!i_totals && i_valid && any_r) || i_wrap;

  always_ff @(posedge i_clk) begin
    if (i_clear || i_prepare) begin
      any_r <= 1'b0;
      prefix_r <= '0;
    end else if (!i_totals && i_valid) begin
      any_r <= 1'b1;
      prev_bin_r <= i_bin;
      prefix_r <= prefix_r + TOTAL_W'(i_weight);
      if (!any_r) first_bin_r <= i_bin;
    end
  end

  // candidate: centroid distance of the channel taken with this gap outside, from its
  // alias nearest to r, plus a quarter of its span, both in units of the total weight
  logic [4:0] cand_valid_r;
  logic [BIN_W-1:0] cand_first_r[5];
  logic [BIN_W-1:0] cand_last_r;
  logic [TOTAL_W-1:0] cand_prefix_r;
  logic [BIN_W-1:0] cand_span_r[4];
  logic signed [X_W-1:0] x_r;
  logic signed [X_W-1:0] x_alias_r[3];
  logic [1:0] alias_r;
  logic [1:0] alias_q_r[2];
  logic [X_W-1:0] span_weight_r;
  logic [X_W-1:0] span_quarter_r;
  logic [X_W-1:0] error_r;
  logic [X_W-1:0] score_r;
  logic best_valid_r;
  logic [X_W-1:0] best_score_r;
  logic signed [POS_W-1:0] alias_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cand_valid_r <= '0;
    else cand_valid_r <= {cand_valid_r[3:0], cand_in};
  end

  always_ff @(posedge i_clk) begin
    if (cand_in) begin
      cand_first_r[0] <= i_wrap ? first_bin_r : i_bin;
      cand_last_r <= prev_bin_r;
      cand_prefix_r <= i_wrap ? '0 : prefix_r;
    end
    if (cand_valid_r[0]) begin
      cand_first_r[1] <= cand_first_r[0];
      cand_span_r[0] <= (cand_last_r - cand_first_r[0]) & (i_size - 1'b1);
      x_r <= base_r + $signed(X_W'(cand_prefix_r) << i_log2);
    end
    if (cand_valid_r[1]) begin
      cand_first_r[2] <= cand_first_r[1];
      cand_span_r[1] <= cand_span_r[0];
      alias_r <= (x_r < half_r) ? 2'd0 : (x_r < three_half_r) ? 2'd1 : 2'd2;
      x_alias_r[0] <= x_r;
      x_alias_r[1] <= x_r - full_r;
      x_alias_r[2] <= x_r - (full_r <<< 1);
      span_weight_r <= X_W'(cand_span_r[0]) * X_W'(total_r);
    end
    if (cand_valid_r[2]) begin
      cand_first_r[3] <= cand_first_r[2];
      cand_span_r[2] <= cand_span_r[1];
      alias_q_r[0] <= alias_r;
      error_r <= (x_alias_r[alias_r] < 0) ? $unsigned(
          -x_alias_r[alias_r]
      ) : $unsigned(
          x_alias_r[alias_r]
      );
      span_quarter_r <= span_weight_r >> 2;
    end
    if (cand_valid_r[3]) begin
      cand_first_r[4] <= cand_first_r[3];
      cand_span_r[3] <= cand_span_r[2];
      alias_q_r[1] <= alias_q_r[0];
      score_r <= error_r + span_quarter_r;
    end
  end

  always_comb begin
    case (alias_q_r[1])
      2'd0: alias_first = $signed(POS_W'(cand_first_r[4]));
      2'd1: alias_first = $signed(POS_W'(cand_first_r[4])) - $signed(POS_W'(i_size));
      default: alias_first = $signed(POS_W'(cand_first_r[4])) - $signed(POS_W'(i_size) << 1);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      best_valid_r <= 1'b0;
    end else if (cand_valid_r[4] && (!best_valid_r || score_r < best_score_r)) begin
      best_valid_r <= 1'b1;
      best_score_r <= score_r;
      o_first <= alias_first;
      o_span <= cand_span_r[3];
    end
  end

endmodule
