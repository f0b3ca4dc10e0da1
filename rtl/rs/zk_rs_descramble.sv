module zk_rs_descramble
  import zk_rs_pkg::*;
#(
    parameter  int LAYERS  = zk_build_pkg::LAYERS,
    localparam int LAYER_W = (LAYERS > 1) ? $clog2(LAYERS) : 1
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic      [PRBS_W-1:0] i_seed,
    input  logic                   i_valid,
    input  rs_byte_t               i_byte,
    output logic                   o_valid,
    output rs_clear_t              o_byte
);


  logic [PRBS_W-1:0] prbs_r[LAYERS];
  logic [PRBS_W-1:0] prbs_now;
  logic [LAYER_W-1:0] layer;
  logic valid_r;
  rs_clear_t byte_r;

  assign layer = i_byte.layer[LAYER_W-1:0];

  // the register restarts from the seed on the first byte after a frame's sync byte, and bytes
  // of a frame's codewords that are not decoded still advance it
  assign prbs_now = i_byte.prbs_reset ? i_seed : prbs_r[layer];

  for (genvar layer_index = 0; layer_index < LAYERS; layer_index++) begin : g_layer
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        prbs_r[layer_index] <= '0;
      end else if (i_valid && !i_byte.first && (layer == LAYER_W'(unsigned'(layer_index)))) begin
        prbs_r[layer_index] <= prbs_advance(prbs_now);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (i_valid || valid_r) begin
      valid_r <= i_valid && i_byte.run;
    end
  end

  // sync bytes are sent as received and leave the register as it is
  always_ff @(posedge i_clk) begin
    if (i_valid && i_byte.run) begin
      byte_r.layer <= i_byte.layer;
      byte_r.first <= i_byte.first;
      byte_r.last  <= i_byte.last;
      byte_r.store <= i_byte.store;
      byte_r.meta  <= i_byte.meta;
      byte_r.data  <= i_byte.first ? i_byte.data : i_byte.data ^ prbs_byte(prbs_now);
    end
  end

  assign o_valid = valid_r;
  assign o_byte  = byte_r;

`ifndef SYNTHESIS
  a_run_or_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_byte.run || i_byte.advance));
  a_layer_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> int'(i_byte.layer) < LAYERS);
`endif

endmodule
