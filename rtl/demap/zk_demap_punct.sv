module zk_demap_punct
  import zk_pkg::*;
  import zk_demap_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // deinterleaved cell, bit 0 first
    input logic                         i_load,
    input zk_btag_t                     i_tag,
    input zk_rate_e                     i_rate,
    input logic     [  CELL_BITS_W-1:0] i_count,
    input logic                         i_stop,
    input logic                         i_live,
    input zk_llr_t  [CELL_BITS_MAX-1:0] i_bits,

    input logic [DEMAP_LAYERS-1:0] i_restart,

    output logic                   o_bit_done,
    output logic                   o_free,
    output logic [OUT_COUNT_W-1:0] o_count,

    output logic         o_llr_valid,
    input  logic         i_llr_ready,
    output zk_llr_pair_t o_llr_data,
    output zk_btag_t     o_llr_tag,
    output logic         o_busy
);

  // serializer
  logic [CELL_BITS_W-1:0] left_r;
  zk_llr_t [CELL_BITS_MAX-1:0] bits_r;
  zk_btag_t tag_r;
  logic [DEMAP_LAYER_W-1:0] layer_r;
  zk_rate_e rate_r;
  logic first_r;
  logic frame_r;
  logic stop_r;
  logic live_r;

  // per-layer puncture state
  logic [PHASE_W-1:0] phase_r[DEMAP_LAYERS];
  zk_llr_t hold_r[DEMAP_LAYERS];

  // output buffer
  zk_llr_pair_t buf_data_r[OUT_DEPTH];
  zk_btag_t buf_tag_r[OUT_DEPTH];
  logic [OUT_PTR_W-1:0] wr_ptr_r;
  logic [OUT_PTR_W-1:0] rd_ptr_r;
  logic [OUT_COUNT_W-1:0] count_r;

  logic active;
  logic last_bit;
  logic bit_live;
  logic step_live;
  logic [PHASE_W-1:0] phase;
  logic [PHASE_W:0] phase_inc;
  logic [PHASE_W-1:0] phase_nxt;
  logic is_x;
  logic emit;
  zk_llr_pair_t step;
  zk_btag_t step_tag;
  logic push;
  logic pop;

  assign active = (left_r != '0);
  assign last_bit = (int'(left_r) == 1);
  assign bit_live = active && live_r && !i_restart[layer_r];
  assign step_live = bit_live && !stop_r;
  assign o_bit_done = active;
  assign o_free = !active || last_bit;

  // bit position in the period
  assign phase = (first_r && frame_r) ? '0 : phase_r[layer_r];
  assign phase_inc = {1'b0, phase} + 1'b1;
  assign phase_nxt = (phase_inc == period_bits(rate_r)) ? '0 : phase_inc[PHASE_W-1:0];
  assign is_x = x_positions(rate_r) [phase];
  assign emit = (phase != '0);

  // step of the bit, the missing half erased
  always_comb begin
    step.g1 = '0;
    step.g2 = '0;
    if (is_x) begin
      step.g1 = bits_r[0];
    end else begin
      step.g2 = bits_r[0];
      if (int'(phase) == 1) begin
        step.g1 = hold_r[layer_r];
      end
    end
    step_tag = tag_r;
    step_tag.frame_start = frame_r;
    step_tag.valid = 1'b1;

    // end-of-stream marker: an invalid step with the frame start
    if (stop_r) begin
      step = '0;
      step_tag.valid = 1'b0;
    end
  end

  assign push = bit_live && (emit || stop_r);
  assign pop  = o_llr_valid && i_llr_ready;

  // serializer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_r <= '0;
    end else if (i_load) begin
      left_r <= i_count;
    end else if (active) begin
      left_r <= left_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      bits_r  <= i_bits;
      tag_r   <= i_tag;
      layer_r <= DEMAP_LAYER_W'(i_tag.layer);
      rate_r  <= i_rate;
      first_r <= 1'b1;
      frame_r <= i_tag.frame_start;
      stop_r  <= i_stop;
      live_r  <= i_live && !restart_of(i_tag.layer, i_restart);
    end else if (active) begin
      for (int index = 0; index < CELL_BITS_MAX - 1; index++) begin
        bits_r[index] <= bits_r[index+1];
      end
      bits_r[CELL_BITS_MAX-1] <= '0;
      first_r <= 1'b0;
      if (push) begin
        frame_r <= 1'b0;
      end
      if (i_restart[layer_r]) begin
        live_r <= 1'b0;
      end
    end
  end

  // puncture phase and held x per layer
  for (genvar layer = 0; layer < DEMAP_LAYERS; layer++) begin : g_layer
    logic mine;
    assign mine = step_live && (int'(layer_r) == layer);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        phase_r[layer] <= '0;
      end else if (i_restart[layer]) begin
        phase_r[layer] <= '0;
      end else if (mine) begin
        phase_r[layer] <= phase_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        hold_r[layer] <= '0;
      end else if (i_restart[layer]) begin
        hold_r[layer] <= '0;
      end else if (mine && phase == '0) begin
        hold_r[layer] <= bits_r[0];
      end
    end
  end

  // output buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else if (push || pop) begin
      if (push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      count_r <= count_r + OUT_COUNT_W'(push) - OUT_COUNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      buf_data_r[wr_ptr_r] <= step;
    end
  end

  // a restart invalidates the layer's waiting steps, but not the one presented
  for (genvar entry = 0; entry < OUT_DEPTH; entry++) begin : g_entry
    logic write_here;
    logic waiting;
    logic kill;
    assign write_here = push && (int'(wr_ptr_r) == entry);
    assign waiting = (int'(OUT_PTR_W'(entry - int'(rd_ptr_r))) < int'(count_r)) &&
        (int'(rd_ptr_r) != entry);
    assign kill = waiting && buf_tag_r[entry].valid && restart_of(
        buf_tag_r[entry].layer, i_restart
    );

    always_ff @(posedge i_clk) begin
      if (write_here) begin
        buf_tag_r[entry] <= step_tag;
      end else if (kill) begin
        buf_tag_r[entry].valid <= 1'b0;
      end
    end
  end

  assign o_count = count_r;
  assign o_busy = active;
  assign o_llr_valid = i_rst_n && (count_r != '0);
  assign o_llr_data = buf_data_r[rd_ptr_r];
  assign o_llr_tag = buf_tag_r[rd_ptr_r];

`ifndef SYNTHESIS
  a_load_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> (!active || last_bit));
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> (int'(count_r) != OUT_DEPTH || pop));
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_llr_valid && !i_llr_ready) |=> (o_llr_valid && $stable(
      o_llr_data
  ) && $stable(
      o_llr_tag
  )));
`endif

endmodule
