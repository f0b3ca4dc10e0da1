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
    input logic [BIN_W-1:0] i_ref_bin,

    // surviving bins in bin order, then the wrap gap
    input logic             i_clear,
    input logic             i_valid,
    input logic [BIN_W-1:0] i_bin,
    input logic             i_wrap,

    output logic signed [POS_W-1:0] o_first,
    output logic        [BIN_W-1:0] o_span
);

  localparam int SCORE_W = BIN_W + 4;

  logic [BIN_W-1:0] mask;
  assign mask = i_size - 1'b1;

  // survivors so far
  logic any_r;
  logic [BIN_W-1:0] first_bin_r;
  logic [BIN_W-1:0] prev_bin_r;
  logic cand_in;

  assign cand_in = (i_valid && any_r) || i_wrap;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      any_r <= 1'b0;
    end else if (i_valid) begin
      any_r <= 1'b1;
      prev_bin_r <= i_bin;
      if (!any_r) first_bin_r <= i_bin;
    end
  end

  // candidate: first path at its alias nearest to r, scored 8 d + s
  logic [3:0] cand_valid_r;
  logic [BIN_W-1:0] cand_first_r;
  logic [BIN_W-1:0] cand_last_r;
  logic [BIN_W-1:0] cand_span_r[3];
  logic [BIN_W-1:0] cand_offset_r;
  logic [BIN_W-1:0] cand_dist_r;
  logic signed [POS_W-1:0] cand_pos_r[2];
  logic [SCORE_W-1:0] cand_score_r;
  logic best_valid_r;
  logic [SCORE_W-1:0] best_score_r;
  logic far;

  assign far = cand_offset_r > (i_size >> 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cand_valid_r <= '0;
    else cand_valid_r <= {cand_valid_r[2:0], cand_in};
  end

  always_ff @(posedge i_clk) begin
    if (cand_in) begin
      cand_first_r <= i_wrap ? first_bin_r : i_bin;
      cand_last_r  <= prev_bin_r;
    end
    if (cand_valid_r[0]) begin
      cand_span_r[0] <= (cand_last_r - cand_first_r) & mask;
      cand_offset_r  <= (i_ref_bin - cand_first_r) & mask;
    end
    if (cand_valid_r[1]) begin
      cand_span_r[1] <= cand_span_r[0];
      cand_dist_r <= far ? i_size - cand_offset_r : cand_offset_r;
      cand_pos_r[0] <= far ? $signed(
          POS_W'(i_ref_bin)
      ) - $signed(
          POS_W'(cand_offset_r)
      ) + $signed(
          POS_W'(i_size)
      ) : $signed(
          POS_W'(i_ref_bin)
      ) - $signed(
          POS_W'(cand_offset_r)
      );
    end
    if (cand_valid_r[2]) begin
      cand_span_r[2] <= cand_span_r[1];
      cand_pos_r[1]  <= cand_pos_r[0];
      cand_score_r   <= (SCORE_W'(cand_dist_r) << 3) + SCORE_W'(cand_span_r[1]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      best_valid_r <= 1'b0;
    end else if (cand_valid_r[3] && (!best_valid_r || cand_score_r < best_score_r)) begin
      best_valid_r <= 1'b1;
      best_score_r <= cand_score_r;
      o_first <= cand_pos_r[1];
      o_span <= cand_span_r[2];
    end
  end

`ifndef SYNTHESIS
  a_span_in_circle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) best_valid_r |-> o_span < i_size);
  a_first_near_reference :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) best_valid_r |-> (o_first >= $signed(
      POS_W'(i_ref_bin)
  ) - $signed(
      POS_W'(i_size >> 1)
  )) && (o_first < $signed(
      POS_W'(i_ref_bin)
  ) + $signed(
      POS_W'(i_size >> 1)
  )));
`endif

endmodule
