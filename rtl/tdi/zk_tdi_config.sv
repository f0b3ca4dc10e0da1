module zk_tdi_config
  import zk_pkg::*;
  import zk_tdi_pkg::*;
#(
    parameter  int SEGMENTS   = zk_build_pkg::SEGMENTS,
    parameter  int LAYERS     = zk_build_pkg::LAYERS,
    parameter  int BANKS      = zk_build_pkg::TDI_BANKS,
    parameter  int BANK_CELLS = zk_build_pkg::TDI_BANK_CELLS,
    parameter  int REGION     = REGION_CELLS,
    parameter  int KSUM_W     = 16,
    localparam int LEN_W      = KSUM_W + 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // load request, taken while the pipeline is empty
    input logic          i_load,
    input zk_mode_e      i_mode,
    input zk_param_set_t i_set,
    input zk_epoch_t     i_epoch,

    input logic [KSUM_W-1:0] i_factor_sum[TABLE_MODES],

    output logic      o_busy,
    output logic      o_configured,
    output zk_mode_e  o_mode,
    output zk_epoch_t o_epoch,

    output logic      [SEGMENTS-1:0] o_seg_active,
    output zk_layer_e                o_seg_layer [SEGMENTS],
    output logic      [ ICODE_W-1:0] o_seg_icode [SEGMENTS],
    output logic      [SEGMENTS-1:0] o_seg_error,
    output logic      [SEGMENTS-1:0] o_restart,
    output logic      [   BANKS-1:0] o_bank_sleep
);

  typedef enum logic [1:0] {
    C_IDLE,
    C_LENGTH,
    C_BANKS
  } config_state_e;

  // what a segment depends on, so an equal signature keeps it streaming
  typedef struct packed {
    logic            active;
    zk_layer_e       layer;
    logic [3:0]      first;
    zk_layer_param_t param;
  } seg_signature_t;

  config_state_e state_r;
  logic configured_r;
  zk_mode_e mode_r;
  zk_epoch_t epoch_r;
  zk_param_set_t set_r;
  logic [SEGMENTS-1:0] restart_r;
  logic [LAYERS-1:0] layer_error_r;
  logic [LEN_W-1:0] layer_length_r[LAYERS];
  logic [BANKS-1:0] bank_sleep_r;
  logic [SEGMENTS-1:0] seg_active_r;
  zk_layer_e seg_layer_r[SEGMENTS];
  logic [ICODE_W-1:0] seg_icode_r[SEGMENTS];
  logic [SEGMENTS-1:0] seg_error_r;

  seg_signature_t old_signature[SEGMENTS];
  seg_signature_t new_signature[SEGMENTS];

  // segment to layer map, layers in order A, B, C from segment 0
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic seg_signature_t signature(input zk_param_set_t set, input int segment);
    seg_signature_t result;
    logic [4:0] first;
    logic [4:0] last;
    result = '{active: 1'b0, layer: LAYER_NULL, first: '0, param: '0};
    first  = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      last = first + 5'(set.layer[layer].segments);
      if (result.layer == LAYER_NULL && segment >= int'(first) && segment < int'(last)) begin
        result.layer  = zk_layer_e'(layer);
        result.first  = 4'(first);
        result.param  = set.layer[layer];
        result.active = (set.layer[layer].modulation != MOD_NONE) && (layer == 0 || !set.partial_rx);
      end
      first = last;
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int layer_index(input zk_layer_e layer);
    return (int'(layer) < LAYERS) ? int'(layer) : 0;
  endfunction

  for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_signature
    assign old_signature[segment] = signature(set_r, segment);
    assign new_signature[segment] = signature(i_set, segment);
  end

  // load sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= C_IDLE;
    end else if (i_load || state_r != C_IDLE) begin
      case (state_r)
        C_IDLE:   state_r <= C_LENGTH;
        C_LENGTH: state_r <= C_BANKS;
        C_BANKS:  state_r <= C_IDLE;
        default:  state_r <= C_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      configured_r <= 1'b0;
      mode_r <= MODE_1;
      epoch_r <= '0;
      set_r <= '0;
    end else if (i_load) begin
      configured_r <= 1'b1;
      mode_r <= i_mode;
      epoch_r <= i_epoch;
      set_r <= i_set;
    end
  end

  // segment map
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_active_r <= '0;
      for (int segment = 0; segment < SEGMENTS; segment++) begin
        seg_layer_r[segment] <= LAYER_NULL;
        seg_icode_r[segment] <= '0;
      end
    end else if (i_load) begin
      for (int segment = 0; segment < SEGMENTS; segment++) begin
        seg_active_r[segment] <= new_signature[segment].active;
        seg_layer_r[segment]  <= new_signature[segment].layer;
        seg_icode_r[segment]  <= new_signature[segment].param.interleave;
      end
    end
  end

  // restart what changed, everything after a mode change or the first load
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_r <= '0;
    end else if (i_load || restart_r != '0) begin
      for (int segment = 0; segment < SEGMENTS; segment++) begin
        restart_r[segment] <= i_load && (!configured_r || i_mode != mode_r ||
            old_signature[segment] != new_signature[segment]);
      end
    end
  end

  // used length and overflow per layer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      layer_error_r <= '0;
      for (int layer = 0; layer < LAYERS; layer++) layer_length_r[layer] <= '0;
    end else if (state_r == C_LENGTH) begin
      for (int layer = 0; layer < LAYERS; layer++) begin
        logic [1:0] code;
        logic [LEN_W-1:0] length;
        code = set_r.layer[layer].interleave;
        length = (code == 2'd0) ? '0 :
            LEN_W'(i_factor_sum[mode_r]) << interleave_shift(mode_r, code);
        layer_length_r[layer] <= length;
        layer_error_r[layer]  <= (int'(length) > REGION);
      end
    end
  end

  // a bank sleeps unless an active segment's used cells reach into it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_sleep_r <= '1;
      seg_error_r  <= '0;
    end else if (state_r == C_BANKS) begin
      for (int segment = 0; segment < SEGMENTS; segment++) begin
        seg_error_r[segment] <= seg_active_r[segment] &&
            layer_error_r[layer_index(seg_layer_r[segment])];
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        logic awake;
        awake = 1'b0;
        for (int segment = 0; segment < SEGMENTS; segment++) begin
          logic [LEN_W-1:0] length;
          longint base;
          logic used;
          length = layer_length_r[layer_index(seg_layer_r[segment])];
          base = longint'(segment) * longint'(REGION);
          used = seg_active_r[segment] && (length != '0) &&
              !layer_error_r[layer_index(seg_layer_r[segment])];
          if (used && base < (longint'(bank) + 1) * longint'(BANK_CELLS) &&
              base + longint'(length) > longint'(bank) * longint'(BANK_CELLS)) begin
            awake = 1'b1;
          end
        end
        bank_sleep_r[bank] <= !awake;
      end
    end
  end

  assign o_busy = (state_r != C_IDLE);
  assign o_configured = configured_r;
  assign o_mode = mode_r;
  assign o_epoch = epoch_r;
  assign o_restart = restart_r;
  assign o_bank_sleep = bank_sleep_r;

  assign o_seg_active = seg_active_r;
  assign o_seg_layer = seg_layer_r;
  assign o_seg_icode = seg_icode_r;
  assign o_seg_error = seg_error_r;

`ifndef SYNTHESIS
  a_load_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> (state_r == C_IDLE));
`endif

endmodule
