module zk_pilot_kind
  import zk_pkg::*;
  import zk_pilot_pkg::*;
(
    input  zk_layer_param_t [LAYERS_MAX-1:0] i_layers,
    input  zk_pilot_class_t                  i_class,
    input  logic            [           7:0] i_symbol,
    input  zk_carrier_t                      i_carrier,
    input  zk_carrier_t                      i_c0,
    input  logic                             i_frame_start,
    input  zk_frame_t                        i_frame,
    input  zk_epoch_t                        i_epoch,
    input  logic                             i_impulse,
    output logic                             o_flag_union,
    output logic                             o_flag_fixed,
    output logic                             o_flag_est,
    output logic                             o_flag_sp,
    output logic                             o_flag_sp_unknown,
    output zk_tag_t                          o_tag,
    output logic                             o_flip,
    output logic                             o_tm,
    output logic            [           1:0] o_code_coh,
    output logic            [           1:0] o_code_dif
);

  // segment layouts of the parameter copy
  logic [12:0] seg_known;
  logic [12:0] seg_dif;
  zk_layer_e seg_layer[13];
  logic [4:0] bound_a;
  logic [4:0] bound_b;
  logic [4:0] bound_c;

  function automatic logic [4:0] used(input logic [3:0] count);
    return (count == 4'd15) ? 5'd0 : {1'b0, count};
  endfunction

  assign bound_a = used(i_layers[0].segments);
  assign bound_b = bound_a + used(i_layers[1].segments);
  assign bound_c = bound_b + used(i_layers[2].segments);

  always_comb begin
    for (int seg = 0; seg < 13; seg++) begin
      zk_mod_e modulation;
      if (5'(unsigned'(seg)) < bound_a) begin
        seg_layer[seg] = LAYER_A;
        modulation = i_layers[0].modulation;
      end else if (5'(unsigned'(seg)) < bound_b) begin
        seg_layer[seg] = LAYER_B;
        modulation = i_layers[1].modulation;
      end else if (5'(unsigned'(seg)) < bound_c) begin
        seg_layer[seg] = LAYER_C;
        modulation = i_layers[2].modulation;
      end else begin
        seg_layer[seg] = LAYER_NULL;
        modulation = MOD_NONE;
      end
      seg_known[seg] = (seg_layer[seg] != LAYER_NULL) && (modulation inside {MOD_DQPSK, MOD_QPSK,
                                                                             MOD_16QAM, MOD_64QAM});
      seg_dif[seg] = (modulation == MOD_DQPSK);
    end
  end

  // flags of the walker position
  logic class_known;
  logic class_dif;
  logic [1:0] class_code;
  always_comb begin
    class_known = seg_known[i_class.segment];
    class_dif = seg_dif[i_class.segment];
    class_code = class_dif ? i_class.code_dif : i_class.code_coh;
    o_flag_union = i_class.inband &&
        (i_class.band_edge || (i_class.code_coh != CODE_NONE) || (i_class.code_dif != CODE_NONE));
    o_flag_fixed = i_class.band_edge ||
        ((i_class.code_coh != CODE_NONE) && (i_class.code_dif != CODE_NONE));
    o_flag_est = i_class.band_edge || (class_known ? (class_code != CODE_NONE) :
        ((i_class.code_coh != CODE_NONE) && (i_class.code_dif != CODE_NONE)));
    o_flag_sp = !i_class.band_edge && (class_known ? (!class_dif && (class_code == CODE_NONE)) :
        ((i_class.code_coh == CODE_NONE) && (i_class.code_dif == CODE_NONE)));
    o_flag_sp_unknown = o_flag_sp && !class_known;
  end

  // kind and tag of an output carrier
  always_comb begin
    zk_kind_e kind;
    logic code_tm_coh;
    logic code_tm_dif;
    kind = KIND_DATA;
    if (i_class.band_edge) begin
      kind = KIND_CP;
    end else if (!class_known) begin
      kind = KIND_NULL;
    end else if (class_code == CODE_TMCC) begin
      kind = KIND_TMCC;
    end else if (class_code == CODE_AC) begin
      kind = KIND_AC;
    end else if (class_code == CODE_CP) begin
      kind = KIND_CP;
    end else if (!class_dif && (i_class.k12 == 4'(3 * i_symbol[1:0]))) begin
      kind = KIND_SP;
    end

    o_tag = '0;
    o_tag.symbol_start = (i_carrier == i_c0);
    o_tag.frame_start = (i_carrier == i_c0) && i_frame_start;
    o_tag.frame = i_frame;
    o_tag.symbol = i_symbol;
    o_tag.carrier = i_carrier;
    o_tag.segment = i_class.segment;
    o_tag.kind = kind;
    o_tag.layer = seg_layer[i_class.segment];
    o_tag.epoch = i_epoch;
    o_tag.impulse = i_impulse;
    o_tag.valid = 1'b1;

    o_flip = i_class.wi && (kind inside {KIND_SP, KIND_CP, KIND_TMCC, KIND_AC});
    code_tm_coh = (i_class.code_coh == CODE_TMCC) || (i_class.code_coh == CODE_AC);
    code_tm_dif = (i_class.code_dif == CODE_TMCC) || (i_class.code_dif == CODE_AC);
    o_code_coh = i_class.code_coh;
    o_code_dif = i_class.code_dif;
    if (class_known && class_dif) begin
      o_code_coh = CODE_NONE;
    end
    if (class_known && !class_dif) begin
      o_code_dif = CODE_NONE;
    end
    o_tm = !i_class.band_edge && (class_known ? (kind inside {KIND_TMCC, KIND_AC}) :
                                (code_tm_coh || code_tm_dif));
  end

endmodule
