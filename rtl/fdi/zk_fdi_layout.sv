module zk_fdi_layout
  import zk_pkg::*;
  import zk_fdi_pkg::*;
(
    input logic i_clk,
    input logic i_load,
    // the receive choice plays no part in the grouping
    /* verilator lint_off UNUSEDSIGNAL */
    input zk_param_set_t i_set,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                           o_partial,
    output logic          [LAYERS_MAX-1:0] o_coherent,
    output zk_fdi_count_t [LAYERS_MAX-1:0] o_layer_end,
    output zk_fdi_group_t                  o_group    [2]
);

  localparam logic [4:0] LAST_BOUND = 5'(SEGMENTS_MAX);

  // layer ranges from segment 0 in the order A, B, C
  logic [4:0] bound[LAYERS_MAX+1];
  logic [4:0] range_start[LAYERS_MAX];
  logic [4:0] range_length[LAYERS_MAX];
  logic [LAYERS_MAX-1:0] coherent;

  always_comb begin
    bound[0] = '0;
    for (int layer = 0; layer < LAYERS_MAX; layer++) begin
      logic [4:0] sum;
      sum = bound[layer] + 5'(i_set.layer[layer].segments);
      bound[layer+1] = (sum > LAST_BOUND) ? LAST_BOUND : sum;
    end

    // the partial-reception segment is in no group range
    for (int layer = 0; layer < LAYERS_MAX; layer++) begin
      range_start[layer] = (i_set.partial && bound[layer] == '0) ? 5'd1 : bound[layer];
      range_length[layer] = (bound[layer+1] > range_start[layer]) ?
          bound[layer+1] - range_start[layer] : '0;
      coherent[layer] = (i_set.layer[layer].modulation != MOD_DQPSK);
    end
  end

  // differential group 0, coherent group 1
  zk_fdi_group_t group[2];

  always_comb begin
    for (int kind = 0; kind < 2; kind++) begin
      logic [4:0] running;
      running = '0;
      group[kind] = '0;
      for (int layer = 0; layer < LAYERS_MAX; layer++) begin
        group[kind].member[layer] = (coherent[layer] == kind[0]) && (range_length[layer] != '0);
        group[kind].prefix[layer] = COUNT_W'(running);
        group[kind].offset[layer] = {1'b0, range_start[layer]} - {1'b0, running};
        if (group[kind].member[layer]) begin
          running = running + range_length[layer];
        end
      end
      group[kind].size = COUNT_W'(running);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      o_partial  <= i_set.partial;
      o_coherent <= coherent;
      for (int layer = 0; layer < LAYERS_MAX; layer++) begin
        o_layer_end[layer] <= COUNT_W'(bound[layer+1]);
      end
      o_group[0] <= group[0];
      o_group[1] <= group[1];
    end
  end

endmodule
