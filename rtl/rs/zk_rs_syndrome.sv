module zk_rs_syndrome
  import zk_rs_pkg::*;
#(
    parameter  int LAYERS  = zk_build_pkg::LAYERS,
    localparam int LAYER_W = (LAYERS > 1) ? $clog2(LAYERS) : 1
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  logic       [LAYER_W-1:0] i_layer,
    input  logic                     i_first,
    input  logic                     i_last,
    input  cw_meta_t                 i_meta,
    input  logic       [        7:0] i_data,
    // completed syndromes, one slot per layer
    output logic       [ LAYERS-1:0] o_done,
    output syndromes_t               o_syndromes[LAYERS],
    output cw_meta_t                 o_meta     [LAYERS],
    input  logic       [ LAYERS-1:0] i_take
);

  syndromes_t sum_r[LAYERS];
  cw_meta_t meta_r[LAYERS];
  syndromes_t done_r[LAYERS];
  cw_meta_t done_meta_r[LAYERS];
  logic [LAYERS-1:0] done_valid_r;

  logic [LAYER_W-1:0] layer;
  syndromes_t sum_nxt;

  assign layer = i_layer;

  // horner step, S_i = S_i * alpha^i + r, the first byte of a codeword restarts the sums
  always_comb begin
    for (int index = 0; index < RS_PARITY; index++) begin
      if (i_first) begin
        sum_nxt[index] = i_data;
      end else begin
        sum_nxt[index] = gf_mul(sum_r[layer][index], gf_alpha(index)) ^ i_data;
      end
    end
  end

  for (genvar layer_index = 0; layer_index < LAYERS; layer_index++) begin : g_layer
    logic hit;
    assign hit = i_valid && (layer == LAYER_W'(unsigned'(layer_index)));

    always_ff @(posedge i_clk) begin
      if (hit && !i_last) begin
        sum_r[layer_index] <= sum_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      if (hit && i_first) begin
        meta_r[layer_index] <= i_meta;
      end
    end

    always_ff @(posedge i_clk) begin
      if (hit && i_last) begin
        done_r[layer_index] <= sum_nxt;
        done_meta_r[layer_index] <= meta_r[layer_index];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        done_valid_r[layer_index] <= 1'b0;
      end else if (hit && i_last) begin
        done_valid_r[layer_index] <= 1'b1;
      end else if (i_take[layer_index]) begin
        done_valid_r[layer_index] <= 1'b0;
      end
    end

    assign o_done[layer_index]      = done_valid_r[layer_index];
    assign o_syndromes[layer_index] = done_r[layer_index];
    assign o_meta[layer_index]      = done_meta_r[layer_index];
  end

`ifndef SYNTHESIS
  for (genvar layer_index = 0; layer_index < LAYERS; layer_index++) begin : g_check
    a_slot_free_at_last :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid && i_last && (layer == LAYER_W'(unsigned'(layer_index))) |-> !done_valid_r[layer_index]);
    a_take_only_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_take[layer_index] |-> done_valid_r[layer_index]);
  end
`endif

endmodule
