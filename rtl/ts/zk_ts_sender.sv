module zk_ts_sender
  import zk_pkg::*;
#(
    localparam int LAYERS       = zk_build_pkg::LAYERS,
    localparam int SLOT_W       = 13,
    localparam int WORD_W       = 16,
    localparam int PACKET_WORDS = 94,
    localparam int WORDS_W      = $clog2(PACKET_WORDS + 1),
    localparam int BYTE_W       = $clog2(TS_PACKET_BYTES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,

    // slot timer
    input  logic                   i_slot_pending,
    output logic                   o_slot_take,
    input  logic                   i_frame_due,
    input  zk_frame_t              i_frame,
    input  zk_epoch_t              i_epoch,
    input  logic      [SLOT_W-1:0] i_slots_per_frame,

    // bank state
    input  logic      [1:0] i_switch_source,
    input  logic            i_bank_active,
    input  logic      [1:0] i_bank_ready,
    input  logic      [1:0] i_bank_source,
    output logic            o_bank_switch,
    output logic            o_bank_new,
    output logic            o_bank_error,

    // slot map
    output logic                   o_map_read,
    output logic                   o_map_bank,
    output logic      [SLOT_W-1:0] o_map_slot,
    input  zk_layer_e              i_map_layer,
    output logic                   o_running,
    output logic                   o_bank_in_use,

    // queues
    input  logic      [    LAYERS-1:0]             i_head_valid,
    input  zk_frame_t [    LAYERS-1:0]             i_head_frame,
    input  zk_skip_t  [    LAYERS-1:0]             i_head_skip,
    input  logic      [    LAYERS-1:0]             i_head_error,
    output logic      [    LAYERS-1:0]             o_purge,
    output logic      [    LAYERS-1:0]             o_rd_issue,
    output logic      [    LAYERS-1:0]             o_exempt,
    input  logic      [    LAYERS-1:0][WORD_W-1:0] i_rd_data,
    output logic      [LAYERS_MAX-1:0]             o_late,

    // AXI4-Stream output
    output logic       o_ts_tvalid,
    input  logic       i_ts_tready,
    output logic [7:0] o_ts_tdata,
    output logic       o_ts_tlast,
    output logic [2:0] o_ts_tuser,
    output logic       o_busy
);

  localparam logic [BYTE_W-1:0] LAST_BYTE = BYTE_W'(TS_PACKET_BYTES - 1);

  logic dp_rst_n;
  assign dp_rst_n = i_rst_n && i_dp_rst_n;

  typedef enum logic [2:0] {
    E_IDLE,
    E_FRAME,
    E_MAP_READ,
    E_MAP_WAIT,
    E_DECIDE,
    E_SEND
  } engine_state_e;

  function automatic logic [LAYERS-1:0] layer_mask(input logic [1:0] layer);
    logic [LAYERS-1:0] mask;
    mask = '0;
    for (int index = 0; index < LAYERS; index++) begin
      mask[index] = (int'(layer) == index);
    end
    return mask;
  endfunction

  // null packet bytes
  function automatic logic [7:0] null_byte(input logic [BYTE_W-1:0] index);
    logic [7:0] data;
    case (index)
      8'd0:    data = 8'h47;
      8'd1:    data = 8'h1F;
      8'd3:    data = 8'h10;
      default: data = 8'hFF;
    endcase
    return data;
  endfunction

  // epoch and number of each output frame
  zk_epoch_t frame_epoch_r;
  zk_frame_t frame_number_r;

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      frame_epoch_r <= '0;
      frame_number_r <= '0;
    end else if (i_frame_due) begin
      frame_epoch_r <= i_epoch;
      frame_number_r <= i_frame;
    end
  end

  // slot engine
  engine_state_e state_r;
  engine_state_e state_nxt;
  logic [SLOT_W-1:0] slot_r;
  logic [SLOT_W-1:0] slot_nxt;
  zk_frame_t out_frame_r;
  zk_skip_t layer_slots_r[LAYERS];
  zk_layer_e layer_r;
  logic map_valid_r;
  logic map_bank_r;
  logic map_bank_nxt;
  zk_epoch_t bank_epoch_r;
  logic engine_en;

  logic send_active_r;
  logic send_started_r;
  logic start_send;
  logic start_null;
  logic start_error;
  logic [LAYERS-1:0] purge;
  logic switch_now;
  logic switch_error;
  logic epoch_change;
  logic switch_source;
  logic inactive_bank;
  logic inactive_ready;

  logic head_valid;
  zk_frame_t head_frame;
  zk_skip_t head_skip;
  logic head_error;
  zk_skip_t layer_slots;
  zk_frame_t head_ahead;
  logic head_current;
  logic head_earlier;
  logic head_early;

  // head of the queue the slot names, empty for a null or an absent layer
  always_comb begin
    head_valid  = 1'b0;
    head_frame  = '0;
    head_skip   = '0;
    head_error  = 1'b0;
    layer_slots = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (layer_r == zk_layer_e'(layer)) begin
        head_valid  = i_head_valid[layer];
        head_frame  = i_head_frame[layer];
        head_skip   = i_head_skip[layer];
        head_error  = i_head_error[layer];
        layer_slots = layer_slots_r[layer];
      end
    end
  end

  // frames ahead of the output frame modulo four, 2 and 3 read as one or two frames behind
  assign head_ahead = head_frame - out_frame_r;
  assign head_current = head_valid && (head_ahead == '0);
  assign head_earlier = head_valid && head_ahead[FRAME_W-1];
  // the first packet of a frame entered part way waits for its own slot of the layer
  assign head_early = head_skip > layer_slots;

  assign epoch_change = map_valid_r && (frame_epoch_r != bank_epoch_r);
  assign switch_source = i_switch_source[frame_epoch_r[0]];
  assign inactive_bank = !i_bank_active;
  assign inactive_ready = i_bank_ready[inactive_bank] &&
      (i_bank_source[inactive_bank] == switch_source);

  always_comb begin
    state_nxt = state_r;
    slot_nxt = slot_r;
    map_bank_nxt = map_bank_r;
    start_send = 1'b0;
    start_null = 1'b0;
    start_error = 1'b0;
    purge = '0;
    switch_now = 1'b0;
    switch_error = 1'b0;
    case (state_r)
      E_IDLE: begin
        if (i_slot_pending && !send_active_r) begin
          state_nxt = (slot_r == '0) ? E_FRAME : E_MAP_READ;
        end
      end
      E_FRAME: begin
        switch_now = epoch_change && inactive_ready;
        switch_error = epoch_change && !inactive_ready;
        map_bank_nxt = switch_now ? inactive_bank : i_bank_active;
        state_nxt = E_MAP_READ;
      end
      E_MAP_READ: begin
        state_nxt = E_MAP_WAIT;
      end
      E_MAP_WAIT: begin
        state_nxt = E_DECIDE;
      end
      E_DECIDE: begin
        if (layer_r == LAYER_NULL) begin
          start_send = 1'b1;
          start_null = 1'b1;
        end else if (head_earlier) begin
          // left over from an earlier frame
          purge = layer_mask(layer_r);
        end else if (head_current && !head_early) begin
          start_send = 1'b1;
        end else begin
          // nothing of this frame yet, a gap before a part frame, or the next frame's
          start_send  = 1'b1;
          start_null  = 1'b1;
          start_error = 1'b1;
        end
        if (start_send) begin
          slot_nxt  = (slot_r == i_slots_per_frame - 1'b1) ? '0 : slot_r + 1'b1;
          state_nxt = E_SEND;
        end
      end
      E_SEND: begin
        if (!send_active_r) begin
          state_nxt = E_IDLE;
        end
      end
      default: begin
        state_nxt = E_IDLE;
      end
    endcase
  end

  assign engine_en = (state_r != E_IDLE) || i_slot_pending;

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      state_r <= E_IDLE;
      slot_r <= '0;
      map_bank_r <= 1'b0;
    end else if (engine_en) begin
      state_r <= state_nxt;
      slot_r <= slot_nxt;
      map_bank_r <= map_bank_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      out_frame_r <= '0;
    end else if (state_r == E_FRAME) begin
      out_frame_r <= frame_number_r;
    end
  end

  // slots each layer has had in the frame, up to the largest skip
  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_layer_slots
    always_ff @(posedge i_clk) begin
      if (!dp_rst_n) begin
        layer_slots_r[layer] <= '0;
      end else if (state_r == E_FRAME) begin
        layer_slots_r[layer] <= '0;
      end else if (start_send && layer_r == zk_layer_e'(layer) && layer_slots_r[layer] != '1) begin
        layer_slots_r[layer] <= layer_slots_r[layer] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      layer_r <= LAYER_NULL;
    end else if (state_r == E_MAP_WAIT) begin
      layer_r <= i_map_layer;
    end
  end

  // epoch of the last frame reached, none before the first after a reset
  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      map_valid_r <= 1'b0;
      bank_epoch_r <= '0;
    end else if (state_r == E_FRAME) begin
      map_valid_r <= 1'b1;
      bank_epoch_r <= frame_epoch_r;
    end
  end

  // pulses
  logic bank_switch_r;
  logic bank_new_r;
  logic bank_error_r;
  logic [LAYERS_MAX-1:0] late_r;
  logic [LAYERS_MAX-1:0] purge_all;
  logic pulse_en;

  assign pulse_en = (state_r == E_FRAME) || (state_r == E_DECIDE) || bank_switch_r ||
      bank_error_r || (late_r != '0);

  always_comb begin
    purge_all = '0;
    purge_all[LAYERS-1:0] = purge;
  end

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      bank_switch_r <= 1'b0;
      bank_new_r <= 1'b0;
      bank_error_r <= 1'b0;
      late_r <= '0;
    end else if (pulse_en) begin
      bank_switch_r <= switch_now;
      bank_new_r <= map_bank_nxt;
      bank_error_r <= switch_error;
      late_r <= purge_all;
    end
  end

  assign o_slot_take = start_send;
  assign o_map_read = (state_r == E_MAP_READ);
  assign o_map_bank = map_bank_r;
  assign o_map_slot = slot_r;
  assign o_running = map_valid_r;
  assign o_bank_in_use = map_bank_r;
  assign o_bank_switch = bank_switch_r;
  assign o_bank_new = bank_new_r;
  assign o_bank_error = bank_error_r;
  assign o_purge = purge;
  assign o_late = late_r;

  // packet in flight
  logic send_null_r;
  logic send_error_r;
  logic [1:0] send_layer_r;
  logic [WORD_W-1:0] read_word;
  logic [BYTE_W-1:0] byte_r;
  logic [WORDS_W-1:0] words_left_r;
  logic read_pending_r;
  logic [WORD_W-1:0] fifo_head_r;
  logic [WORD_W-1:0] fifo_tail_r;
  logic [1:0] fifo_count_r;
  logic [1:0] fifo_count_nxt;
  logic byte_low_r;
  logic read_issue;
  logic byte_ready;
  logic out_load;
  logic fifo_pop;
  logic last_byte;
  logic keep;
  logic send_en;
  logic [7:0] next_byte;

  // a packet already on the port outlives a datapath reset
  assign keep = send_active_r && send_started_r;

  assign read_issue = send_active_r && !send_null_r && (words_left_r != '0) &&
      ((fifo_count_r + 2'(read_pending_r)) < 2'd2) && (dp_rst_n || keep);
  assign byte_ready = send_null_r || (fifo_count_r != '0);
  assign out_load = send_active_r && byte_ready && (!o_ts_tvalid || i_ts_tready) &&
      (dp_rst_n || keep);
  assign fifo_pop = out_load && !send_null_r && byte_low_r;
  assign last_byte = (byte_r == LAST_BYTE);
  assign next_byte = send_null_r ? null_byte(
      byte_r
  ) : (byte_low_r ? fifo_head_r[7:0] : fifo_head_r[WORD_W-1:8]);

  always_comb begin
    o_rd_issue = '0;
    o_exempt   = '0;
    read_word  = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (int'(send_layer_r) == layer) begin
        o_rd_issue[layer] = read_issue;
        o_exempt[layer] = keep && !send_null_r && (words_left_r != '0);
        read_word = i_rd_data[layer];
      end
    end
  end

  always_comb begin
    fifo_count_nxt = fifo_count_r + 2'(read_pending_r) - 2'(fifo_pop);
  end

  assign send_en = start_send || send_active_r || read_pending_r || !dp_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_active_r <= 1'b0;
      send_started_r <= 1'b0;
      send_null_r <= 1'b0;
      send_error_r <= 1'b0;
      send_layer_r <= '0;
      byte_r <= '0;
      words_left_r <= '0;
      read_pending_r <= 1'b0;
      fifo_count_r <= '0;
      byte_low_r <= 1'b0;
    end else if (!i_dp_rst_n && !keep) begin
      send_active_r  <= 1'b0;
      send_started_r <= 1'b0;
      read_pending_r <= 1'b0;
      fifo_count_r   <= '0;
      words_left_r   <= '0;
    end else if (send_en) begin
      if (start_send) begin
        send_active_r <= 1'b1;
        send_started_r <= 1'b0;
        send_null_r <= start_null;
        send_error_r <= start_null ? start_error : head_error;
        send_layer_r <= start_null ? LAYER_NULL : layer_r;
        byte_r <= '0;
        words_left_r <= start_null ? '0 : WORDS_W'(PACKET_WORDS);
        fifo_count_r <= '0;
        byte_low_r <= 1'b0;
      end else begin
        if (read_issue) begin
          words_left_r <= words_left_r - 1'b1;
        end
        fifo_count_r <= fifo_count_nxt;
        if (out_load) begin
          send_started_r <= 1'b1;
          byte_r <= byte_r + 1'b1;
          byte_low_r <= !byte_low_r && !send_null_r;
          if (last_byte) begin
            send_active_r  <= 1'b0;
            send_started_r <= 1'b0;
          end
        end
      end
      read_pending_r <= read_issue;
    end
  end

  // two-word read buffer
  always_ff @(posedge i_clk) begin
    if (read_pending_r) begin
      if (fifo_count_r == 2'd0 || (fifo_count_r == 2'd1 && fifo_pop)) begin
        fifo_head_r <= read_word;
      end else begin
        fifo_tail_r <= read_word;
      end
    end
    if (fifo_pop && !(read_pending_r && fifo_count_r == 2'd1)) begin
      fifo_head_r <= fifo_tail_r;
    end
  end

  // output register
  logic tvalid_r;
  logic [7:0] tdata_r;
  logic tlast_r;
  logic [2:0] tuser_r;
  logic out_en;

  assign out_en = out_load || (tvalid_r && i_ts_tready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tvalid_r <= 1'b0;
    end else if (out_en) begin
      tvalid_r <= out_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tdata_r <= '0;
      tlast_r <= 1'b0;
      tuser_r <= '0;
    end else if (out_load) begin
      tdata_r <= next_byte;
      tlast_r <= last_byte;
      tuser_r <= {send_error_r, send_layer_r};
    end
  end

  assign o_busy = engine_en || pulse_en || i_frame_due || start_send || send_active_r
      || read_pending_r || out_en;

  // no transfer while in reset
  assign o_ts_tvalid = tvalid_r && i_rst_n;
  assign o_ts_tdata  = tdata_r;
  assign o_ts_tlast  = tlast_r;
  assign o_ts_tuser  = tuser_r;

`ifndef SYNTHESIS
  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ts_tvalid && !i_ts_tready) |=> o_ts_tvalid);
  a_tdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ts_tvalid && !i_ts_tready) |=> $stable(
      {o_ts_tdata, o_ts_tlast, o_ts_tuser}
  ));
  a_fifo_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fifo_count_r + 2'(read_pending_r)) <= 2'd2);
  a_pop_needs_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_pop |-> (fifo_count_r != '0));
  a_words_before_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (out_load && last_byte && !send_null_r) |-> (words_left_r == '0));
  a_purge_only_armed :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) (purge != '0) |-> head_earlier);
  a_one_read_per_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rd_issue));

  // every packet goes out whole with one tuser, a layer's packet as the words of one head
  // packet of that layer, and every purged head is counted late
  logic [BYTE_W-1:0] out_count_r;
  logic [2:0] out_user_r;
  logic [WORDS_W-1:0] words_read_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_count_r <= '0;
    end else if (o_ts_tvalid && i_ts_tready) begin
      out_count_r <= o_ts_tlast ? '0 : out_count_r + 1'b1;
      if (out_count_r == '0) out_user_r <= o_ts_tuser;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_send) begin
      words_read_r <= '0;
    end else if (read_issue) begin
      words_read_r <= words_read_r + 1'b1;
    end
  end

  a_packet_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ts_tvalid |-> (o_ts_tlast == (out_count_r == LAST_BYTE)));
  a_packet_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ts_tvalid && out_count_r != '0) |-> (o_ts_tuser == out_user_r));
  a_packet_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (out_load && last_byte && !send_null_r) |-> (words_read_r == WORDS_W'(unsigned'(PACKET_WORDS))));
  a_read_own_layer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rd_issue != '0) |-> (o_rd_issue == layer_mask(
      send_layer_r
  )));
  a_send_head :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (start_send && !start_null) |-> (head_current && !head_early));
  a_late_counted :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) (purge != '0) |=> (o_late == $past(
      purge_all
  )));
`endif

endmodule
