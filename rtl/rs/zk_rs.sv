module zk_rs
  import zk_pkg::*;
  import zk_rs_pkg::*;
#(
    parameter  int LAYERS  = zk_build_pkg::LAYERS,
    localparam int LAYER_W = (LAYERS > 1) ? $clog2(LAYERS) : 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_dp_rst_n,
    input  logic                      i_test_mode,
    // bytes from zk_vit
    input  logic                      i_byte_valid,
    output logic                      o_byte_ready,
    input  logic         [       7:0] i_byte_data,
    input  zk_btag_t                  i_byte_tag,
    // packets to zk_ts
    output logic                      o_pkt_valid,
    input  logic                      i_pkt_ready,
    output logic         [       7:0] o_pkt_data,
    output zk_pkt_tag_t               o_pkt_tag,
    // per-layer control and events
    input  logic         [LAYERS-1:0] i_restart,
    input  logic         [LAYERS-1:0] i_switch,
    output logic         [LAYERS-1:0] o_locked,
    output logic         [LAYERS-1:0] o_corrected,
    output logic         [LAYERS-1:0] o_uncorrectable,
    // table bus
    input  zk_tbus_req_t              i_tbus_req,
    output zk_tbus_rsp_t              o_tbus_rsp
);

  logic dp_rst_n;
  assign dp_rst_n = i_rst_n && i_dp_rst_n;

  // unit clock, while a byte, codeword or packet is in flight
  logic clk;
  logic activity;
  logic pkt_valid;
  logic deint_busy;
  logic bm_busy;
  logic pktbuf_busy;

  zk_idle_cg u_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(dp_rst_n),
      .i_test_mode(i_test_mode),
      .i_activity(activity),
      .o_clk     (clk)
  );

  logic [PRBS_W-1:0] seed_r;
  logic [LAYERS-1:0] active;

  logic [LAYERS-1:0] ring_room;
  logic [LAYERS-1:0] slot_busy;
  logic [LAYERS-1:0] reserve;
  logic [LAYERS-1:0] abandon;
  logic deint_valid;
  rs_byte_t deint_byte;
  logic clear_valid;
  rs_clear_t clear_byte;
  logic byte_ready;

  syndromes_t syndromes[LAYERS];
  cw_meta_t syndrome_meta[LAYERS];
  logic [LAYERS-1:0] take;
  logic [LAYERS-1:0] result_free;

  logic bm_valid;
  logic [LAYER_W-1:0] bm_layer;
  locator_t bm_lambda;
  evaluator_t bm_omega;
  logic bm_fits;
  logic [3:0] bm_errors;
  cw_meta_t bm_meta;

  logic verdict_valid;
  logic [LAYER_W-1:0] verdict_layer;
  logic verdict_correctable;
  logic [3:0] verdict_errors;

  logic forney_load;
  locator_t forney_lambda;
  evaluator_t forney_omega;
  logic forney_step;
  gf_t forney_error;

  assign activity = i_byte_valid || pkt_valid || (|i_restart) || (|i_switch) || i_tbus_req.valid
      || o_tbus_rsp.ack || deint_busy || clear_valid || (slot_busy != '0) || bm_busy
      || pktbuf_busy || (o_corrected != '0) || (o_uncorrectable != '0);

  zk_rs_deint #(
      .LAYERS(LAYERS)
  ) u_deint (
      .i_clk       (clk),
      .i_rst_n     (dp_rst_n),
      .i_test_mode (i_test_mode),
      .i_byte_valid(i_byte_valid && i_dp_rst_n),
      .o_byte_ready(byte_ready),
      .i_byte_data (i_byte_data),
      .i_byte_tag  (i_byte_tag),
      .i_restart   (i_restart),
      .i_switch    (i_switch),
      .i_ring_room (ring_room),
      .i_slot_busy (slot_busy),
      .o_reserve   (reserve),
      .o_valid     (deint_valid),
      .o_byte      (deint_byte),
      .o_abandon   (abandon),
      .o_active    (active),
      .o_locked    (o_locked),
      .o_busy      (deint_busy)
  );

  assign o_byte_ready = byte_ready && dp_rst_n;

  zk_rs_descramble #(
      .LAYERS(LAYERS)
  ) u_descramble (
      .i_clk  (clk),
      .i_rst_n(dp_rst_n),
      .i_seed (seed_r),
      .i_valid(deint_valid),
      .i_byte (deint_byte),
      .o_valid(clear_valid),
      .o_byte (clear_byte)
  );

  zk_rs_syndrome #(
      .LAYERS(LAYERS)
  ) u_syndrome (
      .i_clk      (clk),
      .i_rst_n    (dp_rst_n),
      .i_valid    (clear_valid),
      .i_layer    (clear_byte.layer[LAYER_W-1:0]),
      .i_first    (clear_byte.first),
      .i_last     (clear_byte.last),
      .i_meta     (clear_byte.meta),
      .i_data     (clear_byte.data),
      .o_done     (slot_busy),
      .o_syndromes(syndromes),
      .o_meta     (syndrome_meta),
      .i_take     (take)
  );

  zk_rs_bm #(
      .LAYERS(LAYERS)
  ) u_bm (
      .i_clk      (clk),
      .i_rst_n    (dp_rst_n),
      .i_done     (slot_busy),
      .i_free     (result_free),
      .i_syndromes(syndromes),
      .i_meta     (syndrome_meta),
      .o_take     (take),
      .o_valid    (bm_valid),
      .o_layer    (bm_layer),
      .o_lambda   (bm_lambda),
      .o_omega    (bm_omega),
      .o_fits     (bm_fits),
      .o_errors   (bm_errors),
      .o_meta     (bm_meta),
      .o_busy     (bm_busy)
  );

  zk_rs_chien #(
      .LAYERS(LAYERS)
  ) u_chien (
      .i_clk        (clk),
      .i_rst_n      (dp_rst_n),
      .i_start      (bm_valid),
      .i_layer      (bm_layer),
      .i_lambda     (bm_lambda),
      .i_fits       (bm_fits),
      .i_errors     (bm_errors),
      .o_valid      (verdict_valid),
      .o_layer      (verdict_layer),
      .o_correctable(verdict_correctable),
      .o_errors     (verdict_errors)
  );

  zk_rs_forney u_forney (
      .i_clk   (clk),
      .i_rst_n (dp_rst_n),
      .i_load  (forney_load),
      .i_lambda(forney_lambda),
      .i_omega (forney_omega),
      .i_step  (forney_step),
      .o_error (forney_error)
  );

  zk_rs_pktbuf #(
      .LAYERS(LAYERS)
  ) u_pktbuf (
      .i_clk                (clk),
      .i_rst_n              (dp_rst_n),
      .i_test_mode          (i_test_mode),
      .i_valid              (clear_valid),
      .i_layer              (clear_byte.layer[LAYER_W-1:0]),
      .i_store              (clear_byte.store),
      .i_last               (clear_byte.last),
      .i_data               (clear_byte.data),
      .i_reserve            (reserve),
      .i_abandon            (abandon),
      .o_room               (ring_room),
      .o_result_free        (result_free),
      .i_bm_valid           (bm_valid),
      .i_bm_layer           (bm_layer),
      .i_bm_lambda          (bm_lambda),
      .i_bm_omega           (bm_omega),
      .i_bm_meta            (bm_meta),
      .i_verdict_valid      (verdict_valid),
      .i_verdict_layer      (verdict_layer),
      .i_verdict_correctable(verdict_correctable),
      .o_forney_load        (forney_load),
      .o_forney_lambda      (forney_lambda),
      .o_forney_omega       (forney_omega),
      .o_forney_step        (forney_step),
      .i_forney_error       (forney_error),
      .o_pkt_valid          (pkt_valid),
      .i_pkt_ready          (i_pkt_ready && dp_rst_n),
      .o_pkt_data           (o_pkt_data),
      .o_pkt_tag            (o_pkt_tag),
      .o_busy               (pktbuf_busy)
  );

  assign o_pkt_valid = pkt_valid && dp_rst_n;

  // decoder events
  for (genvar layer_index = 0; layer_index < LAYERS; layer_index++) begin : g_event
    logic hit;
    assign hit = verdict_valid && (verdict_layer == LAYER_W'(unsigned'(layer_index)));
    always_ff @(posedge clk) begin
      if (!dp_rst_n) begin
        o_corrected[layer_index]     <= 1'b0;
        o_uncorrectable[layer_index] <= 1'b0;
      end else if (hit || o_corrected[layer_index] || o_uncorrectable[layer_index]) begin
        o_corrected[layer_index]     <= hit && verdict_correctable && (verdict_errors != '0);
        o_uncorrectable[layer_index] <= hit && !verdict_correctable;
      end
    end
  end

  // seed table, written only while every layer hunts
  localparam int SEED_INDEX = 0;
  logic table_hit;
  logic running;
  logic index_ok;
  assign running   = |active;
  assign table_hit = i_tbus_req.valid && (i_tbus_req.table_id == TABLE_ED_SEED) && !o_tbus_rsp.ack;
  assign index_ok  = i_tbus_req.index == TABLE_INDEX_W'(unsigned'(SEED_INDEX));

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      seed_r <= '0;
    end else if (table_hit && i_tbus_req.write && index_ok && !running) begin
      seed_r <= i_tbus_req.wdata[PRBS_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      o_tbus_rsp <= TBUS_RSP_IDLE;
    end else if (table_hit || o_tbus_rsp.ack) begin
      o_tbus_rsp.ack   <= table_hit;
      o_tbus_rsp.err   <= table_hit && (!index_ok || (i_tbus_req.write && running));
      o_tbus_rsp.rdata <= (table_hit && !i_tbus_req.write && index_ok) ? 32'(seed_r) : '0;
    end
  end

`ifndef SYNTHESIS
  a_no_transfer_in_reset :
  assert property (@(posedge i_clk) !dp_rst_n |-> !o_byte_ready && !o_pkt_valid);
  a_ack_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tbus_rsp.ack |=> !o_tbus_rsp.ack);
  a_packet_order :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      o_pkt_valid && i_pkt_ready && o_pkt_tag.packet_end |-> !o_pkt_tag.packet_start);
`endif

endmodule
