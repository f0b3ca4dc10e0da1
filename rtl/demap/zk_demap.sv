module zk_demap
  import zk_pkg::*;
  import zk_demap_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,
    input logic i_test_mode,

    // cells from zk_tdi
    input  logic     i_cell_valid,
    output logic     o_cell_ready,
    input  zk_cell_t i_cell_data,
    input  zk_btag_t i_cell_tag,

    // steps to zk_vit
    output logic         o_llr_valid,
    input  logic         i_llr_ready,
    output zk_llr_pair_t o_llr_data,
    output zk_btag_t     o_llr_tag,

    input zk_param_set_t [1:0] i_param_sets,
    input zk_mode_e i_mode,
    input logic [DEMAP_LAYERS-1:0] i_layer_restart,

    input  zk_tbus_req_t i_tbus_req,
    output zk_tbus_rsp_t o_tbus_rsp,

    output logic [DEMAP_LAYERS-1:0] o_running
);

  typedef enum logic [1:0] {
    ACT_DROP,
    ACT_STOP,
    ACT_START,
    ACT_NEXT
  } action_e;

  typedef logic [PREV_ADDR_W-1:0] prev_addr_t;

  logic dp_rst_n;

  assign dp_rst_n = i_rst_n && i_dp_rst_n;

  // published entry of the cell's layer and its dqpsk span
  zk_mod_e published_mod;
  zk_rate_e published_rate;
  logic [SEG_SUM_W-1:0] segments_below;
  logic [SEG_SUM_W-1:0] segments_own;
  logic [SEG_SUM_W-1:0] segments_through;
  logic [PREV_ADDR_W-1:0] span_first;
  logic [SPAN_W-1:0] span_end;
  logic span_ok;

  always_comb begin
    published_mod  = MOD_NONE;
    published_rate = RATE_NONE;
    segments_below = '0;
    segments_own   = '0;
    for (int index = 0; index < DEMAP_LAYERS; index++) begin
      if (int'(i_cell_tag.layer) == index) begin
        published_mod  = i_param_sets[i_cell_tag.epoch[0]].layer[index].modulation;
        published_rate = i_param_sets[i_cell_tag.epoch[0]].layer[index].rate;
        segments_own   = SEG_SUM_W'(i_param_sets[i_cell_tag.epoch[0]].layer[index].segments);
      end else if (int'(i_cell_tag.layer) > index) begin
        segments_below = segments_below +
            SEG_SUM_W'(i_param_sets[i_cell_tag.epoch[0]].layer[index].segments);
      end
    end
  end

  // span of the layer's cells, 96 << mode per segment
  assign segments_through = segments_below + segments_own;
  assign span_first = PREV_ADDR_W'(((SPAN_W'(segments_below) << 1) + SPAN_W'(segments_below)) <<
                                   (5 + int'(i_mode)));
  assign span_end = ((SPAN_W'(segments_through) << 1) + SPAN_W'(segments_through)) <<
      (5 + int'(i_mode));
  assign span_ok = (segments_own != '0) && (int'(segments_through) <= zk_build_pkg::SEGMENTS);

  // input register
  logic in_valid_r;
  zk_cell_t in_data_r;
  zk_btag_t in_tag_r;
  logic in_live_r;
  zk_mod_e in_mod_r;
  zk_rate_e in_rate_r;
  prev_addr_t in_first_r;
  prev_addr_t in_last_r;
  logic in_span_ok_r;
  logic in_take;
  logic in_done;

  // unit clock, see the activity term below
  logic clk;
  logic activity;

  zk_idle_cg u_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(dp_rst_n),
      .i_test_mode(i_test_mode),
      .i_activity(activity),
      .o_clk     (clk)
  );

  // ready comes from flops only, so the input takes at most a cell every other clock
  assign in_take = dp_rst_n && !in_valid_r;
  assign o_cell_ready = in_take;

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      in_valid_r <= 1'b0;
    end else if (in_take || in_done) begin
      in_valid_r <= in_take && i_cell_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_take && i_cell_valid) begin
      in_data_r    <= i_cell_data;
      in_tag_r     <= i_cell_tag;
      in_mod_r     <= published_mod;
      in_rate_r    <= published_rate;
      in_first_r   <= span_first;
      in_last_r    <= PREV_ADDR_W'(span_end - 1'b1);
      in_span_ok_r <= span_ok;
    end
  end

  // a restart drops every accepted cell of the layer
  always_ff @(posedge clk) begin
    if (in_take && i_cell_valid) begin
      in_live_r <= !restart_of(i_cell_tag.layer, i_layer_restart);
    end else if (in_valid_r && restart_of(in_tag_r.layer, i_layer_restart)) begin
      in_live_r <= 1'b0;
    end
  end

  // start decision against the layer's context
  zk_demap_front_t front_r[DEMAP_LAYERS];
  zk_demap_front_t front;
  zk_demap_front_t front_nxt;
  logic [DEMAP_LAYER_W-1:0] layer_index;
  logic layer_ok;
  logic qam64_fits;
  logic startable;
  logic changed;
  action_e action;
  logic keep;
  logic pass;
  logic is_dqpsk;
  prev_addr_t position;
  zk_demap_item_t item;
  logic hold_r;

  assign layer_index = DEMAP_LAYER_W'(in_tag_r.layer);
  assign layer_ok = (int'(in_tag_r.layer) < DEMAP_LAYERS);

  always_comb begin
    front = '0;
    for (int index = 0; index < DEMAP_LAYERS; index++) begin
      if (int'(in_tag_r.layer) == index) begin
        front = front_r[index];
      end
    end
  end

  always_comb begin
    case (in_mod_r)
      MOD_QPSK, MOD_16QAM: startable = 1'b1;
      MOD_64QAM: startable = qam64_fits;
      MOD_DQPSK: startable = in_span_ok_r;
      MOD_NONE: startable = 1'b0;
      default: startable = 1'b0;
    endcase
    startable = startable && in_tag_r.frame_start && in_tag_r.valid && rate_known(in_rate_r);
  end

  assign changed = (in_mod_r != front.modulation) || (in_rate_r != front.rate) ||
      (in_mod_r == MOD_DQPSK && (in_first_r != front.first || in_last_r != front.last));

  always_comb begin
    if (!layer_ok || !in_live_r) begin
      action = ACT_DROP;
    end else if (!front.running) begin
      action = startable ? ACT_START : ACT_DROP;
    end else if (in_tag_r.frame_start && changed) begin
      action = startable ? ACT_START : ACT_STOP;
    end else begin
      action = ACT_NEXT;
    end
  end

  assign keep = (action == ACT_START) || (action == ACT_NEXT);

  // A stopped layer's frame-start cell goes on as the end-of-stream marker. zk_vit ends a
  // switched stream there, because the next frame start that can start the layer may be
  // frames away while zk_tdi refills its delay lines.
  assign pass = keep || (action == ACT_STOP);

  // dqpsk position, back to the layer's first entry at every frame start
  always_comb begin
    front_nxt = front;
    if (action == ACT_START) begin
      front_nxt.running = 1'b1;
      front_nxt.modulation = in_mod_r;
      front_nxt.rate = in_rate_r;
      front_nxt.first = in_first_r;
      front_nxt.last = in_last_r;
      front_nxt.has_reference = 1'b0;
    end else if (action == ACT_STOP) begin
      front_nxt.running = 1'b0;
    end
    position = in_tag_r.frame_start ? front_nxt.first : front.position;
    if (keep && front_nxt.modulation == MOD_DQPSK) begin
      if (position == front_nxt.last) begin
        front_nxt.position = front_nxt.first;
        front_nxt.has_reference = 1'b1;
      end else begin
        front_nxt.position = position + 1'b1;
      end
    end
  end

  assign is_dqpsk = keep && front_nxt.modulation == MOD_DQPSK;

  always_comb begin
    item.tag = in_tag_r;
    item.modulation = front_nxt.modulation;
    item.rate = front_nxt.rate;
    item.start = (action == ACT_START);
    item.stop = (action == ACT_STOP);
    item.has_reference = (action != ACT_START) && front.has_reference;
  end

  // stage 1: the previous cell arrives from the ram
  logic s1_valid_r;
  zk_demap_item_t s1_item_r;
  logic s1_live_r;
  zk_cell_t s1_cell_r;
  zk_cell_t s1_prev_r;
  logic s1_move;
  logic soft_ready;

  assign s1_move = s1_valid_r && !hold_r && soft_ready;
  assign in_done = in_valid_r && (!pass || !s1_valid_r || s1_move);

  // each layer's front state runs only on a cell or restart of its own
  for (genvar layer = 0; layer < DEMAP_LAYERS; layer++) begin : g_front
    logic front_clk;
    zk_demap_front_t layer_front_r;

    zk_idle_cg u_front_gate (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_dp_rst_n (dp_rst_n),
        .i_test_mode(i_test_mode),
        .i_activity (i_layer_restart[layer] || (in_valid_r && layer_ok && int'(layer_index) == layer)),
        .o_clk      (front_clk)
    );

    always_ff @(posedge front_clk) begin
      if (!dp_rst_n) begin
        layer_front_r <= FRONT_IDLE;
      end else if (i_layer_restart[layer]) begin
        layer_front_r.running <= 1'b0;
      end else if (in_done && layer_ok && int'(layer_index) == layer && action != ACT_DROP) begin
        layer_front_r <= front_nxt;
      end
    end

    assign front_r[layer] = layer_front_r;
    assign o_running[layer] = front_r[layer].running;
  end

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if ((in_done && pass) || s1_move) begin
      s1_valid_r <= in_done && pass;
    end
  end

  always_ff @(posedge clk) begin
    if (in_done && pass) begin
      s1_item_r <= item;
      s1_cell_r <= in_data_r;
    end
  end

  always_ff @(posedge clk) begin
    if (in_done && pass) begin
      s1_live_r <= !restart_of(in_tag_r.layer, i_layer_restart);
    end else if (s1_valid_r && restart_of(s1_item_r.tag.layer, i_layer_restart)) begin
      s1_live_r <= 1'b0;
    end
  end

  // previous-symbol ram: read as the cell enters stage 1, rewritten in the next clock
  prev_addr_t prev_addr_r;
  zk_cell_t prev_rdata;
  zk_cell_t prev_wdata;
  logic prev_read;

  assign prev_read = in_done && is_dqpsk && in_live_r;

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      hold_r <= 1'b0;
    end else if (prev_read || hold_r) begin
      hold_r <= prev_read;
    end
  end

  always_ff @(posedge clk) begin
    if (prev_read) begin
      prev_addr_r <= position;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_r) begin
      s1_prev_r <= prev_rdata;
    end
  end

  // an invalid cell is stored with csi 0, so it erases the cell after it
  always_comb begin
    prev_wdata = s1_cell_r;
    if (!s1_item_r.tag.valid) begin
      prev_wdata.csi = '0;
    end
  end

  zk_spram #(
      .DEPTH(PREV_DEPTH),
      .WIDTH($bits(zk_cell_t))
  ) u_prev (
      .i_clk  (clk),
      .i_test_mode(i_test_mode),
      .i_ce   (dp_rst_n && (prev_read || hold_r)),
      .i_we   (hold_r),
      .i_addr (hold_r ? prev_addr_r : position),
      .i_wdata(prev_wdata),
      .o_rdata(prev_rdata),
      .i_sleep(1'b0)
  );

  // soft bits
  logic soft_valid;
  zk_demap_item_t soft_item;
  logic soft_live;
  zk_llr_t [CELL_BITS_MAX-1:0] soft_llr;
  logic line_ready;
  zk_quadrant_t [DQPSK_ENTRIES-1:0] dqpsk_quadrant;
  logic soft_dqpsk;
  logic soft_qam64;
  logic soft_busy;
  logic line_busy;
  logic punct_busy;

  zk_demap_soft u_soft (
      .i_clk          (clk),
      .i_rst_n        (dp_rst_n),
      .i_valid        (s1_valid_r && !hold_r),
      .o_ready        (soft_ready),
      .i_item         (s1_item_r),
      .i_live         (s1_live_r),
      .i_cell         (s1_cell_r),
      .i_prev         (s1_prev_r),
      .i_restart      (i_layer_restart),
      .i_quadrant     (dqpsk_quadrant),
      .o_valid        (soft_valid),
      .i_ready        (line_ready),
      .o_item         (soft_item),
      .o_live         (soft_live),
      .o_llr          (soft_llr),
      .o_dqpsk_pending(soft_dqpsk),
      .o_qam64_pending(soft_qam64),
      .o_busy         (soft_busy)
  );

  // bit deinterleaving
  zk_line_layout_t qam64_layout;
  logic [OUT_COUNT_W-1:0] out_count;
  logic bit_done;
  logic punct_load;
  logic punct_free;
  zk_btag_t punct_tag;
  zk_rate_e punct_rate;
  logic [CELL_BITS_W-1:0] punct_count;
  logic punct_stop;
  logic punct_live;
  zk_llr_t [CELL_BITS_MAX-1:0] punct_bits;

  zk_demap_line u_line (
      .i_clk         (clk),
      .i_rst_n       (dp_rst_n),
      .i_test_mode   (i_test_mode),
      .i_valid       (soft_valid),
      .o_ready       (line_ready),
      .i_item        (soft_item),
      .i_live        (soft_live),
      .i_llr         (soft_llr),
      .i_restart     (i_layer_restart),
      .i_qam64_layout(qam64_layout),
      .i_out_count   (out_count),
      .i_bit_done    (bit_done),
      .o_load        (punct_load),
      .i_free        (punct_free),
      .o_tag         (punct_tag),
      .o_rate        (punct_rate),
      .o_count       (punct_count),
      .o_stop        (punct_stop),
      .o_live        (punct_live),
      .o_bits        (punct_bits),
      .o_busy        (line_busy)
  );

  // depuncturing and output buffer
  zk_demap_punct u_punct (
      .i_clk      (clk),
      .i_rst_n    (dp_rst_n),
      .i_load     (punct_load),
      .i_tag      (punct_tag),
      .i_rate     (punct_rate),
      .i_count    (punct_count),
      .i_stop     (punct_stop),
      .i_live     (punct_live),
      .i_bits     (punct_bits),
      .i_restart  (i_layer_restart),
      .o_bit_done (bit_done),
      .o_free     (punct_free),
      .o_count    (out_count),
      .o_llr_valid(o_llr_valid),
      .i_llr_ready(i_llr_ready),
      .o_llr_data (o_llr_data),
      .o_llr_tag  (o_llr_tag),
      .o_busy     (punct_busy)
  );

  // work in flight: a cell at the input, in stage 1 or the previous-symbol read,
  // in the soft pipeline, the line or the serializer, steps in the output buffer,
  // restarts and table-bus requests
  assign activity = i_cell_valid || in_valid_r || s1_valid_r || hold_r || soft_busy || line_busy
      || punct_busy || o_llr_valid || (|i_layer_restart) || i_tbus_req.valid || o_tbus_rsp.ack;

  // tables: a write waits for the start decision of the input cell, and while the table is
  // not in use also for cells that still read it, so a write in use is refused at once
  logic qam64_in_use;
  logic dqpsk_in_use;
  logic qam64_pending;
  logic dqpsk_pending;

  always_comb begin
    qam64_in_use = 1'b0;
    dqpsk_in_use = 1'b0;
    for (int index = 0; index < DEMAP_LAYERS; index++) begin
      if (front_r[index].running && front_r[index].modulation == MOD_64QAM) begin
        qam64_in_use = 1'b1;
      end
      if (front_r[index].running && front_r[index].modulation == MOD_DQPSK) begin
        dqpsk_in_use = 1'b1;
      end
    end
  end

  assign qam64_pending = (in_valid_r && (in_mod_r == MOD_64QAM || front.modulation == MOD_64QAM)) ||
      (!qam64_in_use && (soft_qam64 || (s1_valid_r && s1_item_r.modulation == MOD_64QAM)));
  assign dqpsk_pending = (in_valid_r && (in_mod_r == MOD_DQPSK || front.modulation == MOD_DQPSK)) ||
      (!dqpsk_in_use && (soft_dqpsk || (s1_valid_r && s1_item_r.modulation == MOD_DQPSK)));

  zk_demap_table u_table (
      .i_clk           (clk),
      .i_rst_n         (i_rst_n),
      .i_tbus_req      (i_tbus_req),
      .o_tbus_rsp      (o_tbus_rsp),
      .i_qam64_in_use  (qam64_in_use),
      .i_dqpsk_in_use  (dqpsk_in_use),
      .i_qam64_pending (qam64_pending),
      .i_dqpsk_pending (dqpsk_pending),
      .o_qam64_layout  (qam64_layout),
      .o_qam64_fits    (qam64_fits),
      .o_dqpsk_quadrant(dqpsk_quadrant)
  );

`ifndef SYNTHESIS
  a_in_stable :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (i_cell_valid && !o_cell_ready) |=> (i_cell_valid && $stable(
      i_cell_data
  ) && $stable(
      i_cell_tag
  )));
  a_layer_known :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (in_valid_r && in_tag_r.layer != LAYER_NULL) |-> layer_ok);
  a_prev_port_once :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) !(prev_read && hold_r));
  a_position_in_span :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      prev_read |-> (position >= front_nxt.first && position <= front_nxt.last &&
                     int'(front_nxt.last) < PREV_DEPTH));
  a_no_ports_in_reset :
  assert property (@(posedge i_clk) !dp_rst_n |-> (!o_cell_ready && !o_llr_valid));
`endif

endmodule
