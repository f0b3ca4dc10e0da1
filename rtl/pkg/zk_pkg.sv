package zk_pkg;

  import zk_build_pkg::*;

  // transmission parameters
  typedef enum logic [1:0] {
    MODE_1 = 2'd0,
    MODE_2 = 2'd1,
    MODE_3 = 2'd2
  } zk_mode_e;

  typedef enum logic [1:0] {
    GI_1_4  = 2'd0,
    GI_1_8  = 2'd1,
    GI_1_16 = 2'd2,
    GI_1_32 = 2'd3
  } zk_gi_e;

  // codes as carried in the TMCC frame
  typedef enum logic [2:0] {
    MOD_DQPSK = 3'b000,
    MOD_QPSK  = 3'b001,
    MOD_16QAM = 3'b010,
    MOD_64QAM = 3'b011,
    MOD_NONE  = 3'b111
  } zk_mod_e;

  typedef enum logic [2:0] {
    RATE_1_2  = 3'b000,
    RATE_2_3  = 3'b001,
    RATE_3_4  = 3'b010,
    RATE_5_6  = 3'b011,
    RATE_7_8  = 3'b100,
    RATE_NONE = 3'b111
  } zk_rate_e;

  typedef enum logic [1:0] {
    LAYER_A    = 2'd0,
    LAYER_B    = 2'd1,
    LAYER_C    = 2'd2,
    LAYER_NULL = 2'd3
  } zk_layer_e;

  typedef enum logic [2:0] {
    KIND_DATA = 3'd0,
    KIND_SP   = 3'd1,
    KIND_CP   = 3'd2,
    KIND_TMCC = 3'd3,
    KIND_AC   = 3'd4,
    KIND_NULL = 3'd5
  } zk_kind_e;

  // frame and carrier geometry
  localparam int SYMBOLS_PER_FRAME = 204;
  localparam int SEGMENTS_MAX = 13;
  localparam int LAYERS_MAX = 3;
  localparam int FFT_LOG2_LARGE = 13;
  localparam int CARRIERS_MAX = 5617;
  localparam int DATA_CARRIERS_MAX = 4992;
  localparam int SEG_CARRIERS_MODE1 = 108;
  localparam int SEG_DATA_CARRIERS_MODE1 = 96;
  localparam int TMCC_BITS = 204;
  localparam int TMCC_PARITY_BITS = 82;
  localparam int TS_PACKET_BYTES = 188;
  localparam int RS_PACKET_BYTES = 204;

  localparam int SYMBOL_W = 8;
  localparam int CARRIER_W = 13;
  localparam int SEGMENT_W = 4;
  localparam int EPOCH_W = 4;
  localparam int FRAME_W = 2;
  localparam int SKIP_W = 4;
  localparam int SAMPLE_W = 12;
  localparam int CELL_IQ_W = 8;
  localparam int CELL_CSI_W = 4;
  localparam int LLR_W = 4;

  typedef logic [SYMBOL_W-1:0] zk_symbol_t;
  typedef logic [CARRIER_W-1:0] zk_carrier_t;
  typedef logic [SEGMENT_W-1:0] zk_segment_t;
  typedef logic [EPOCH_W-1:0] zk_epoch_t;
  typedef logic [FRAME_W-1:0] zk_frame_t;
  typedef logic [SKIP_W-1:0] zk_skip_t;

  // carriers per segment and data carriers per segment for a mode
  function automatic logic [9:0] seg_carriers(input zk_mode_e mode);
    logic [9:0] carriers;
    case (mode)
      MODE_1:  carriers = 10'd108;
      MODE_2:  carriers = 10'd216;
      MODE_3:  carriers = 10'd432;
      default: carriers = 10'd432;
    endcase
    return carriers;
  endfunction

  function automatic logic [9:0] seg_data_carriers(input zk_mode_e mode);
    logic [9:0] carriers;
    case (mode)
      MODE_1:  carriers = 10'd96;
      MODE_2:  carriers = 10'd192;
      MODE_3:  carriers = 10'd384;
      default: carriers = 10'd384;
    endcase
    return carriers;
  endfunction

  // log2 of the FFT size of the large build
  function automatic logic [3:0] fft_log2(input zk_mode_e mode);
    logic [3:0] log2;
    case (mode)
      MODE_1:  log2 = 4'd11;
      MODE_2:  log2 = 4'd12;
      MODE_3:  log2 = 4'd13;
      default: log2 = 4'd13;
    endcase
    return log2;
  endfunction

  // samples
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] i;
    logic signed [SAMPLE_W-1:0] q;
  } zk_sample_t;

  localparam int FD_W = 16;

  typedef struct packed {
    logic signed [FD_W-1:0] re;
    logic signed [FD_W-1:0] im;
  } zk_cplx_t;

  // 20-bit equalized cell
  typedef struct packed {
    logic signed [CELL_IQ_W-1:0] i;
    logic signed [CELL_IQ_W-1:0] q;
    logic [CELL_CSI_W-1:0]       csi;
  } zk_cell_t;

  typedef logic signed [LLR_W-1:0] zk_llr_t;

  // frequency-domain stream tag
  typedef struct packed {
    logic        symbol_start;
    logic        frame_start;
    zk_frame_t   frame;
    zk_symbol_t  symbol;
    zk_carrier_t carrier;
    zk_segment_t segment;
    zk_kind_e    kind;
    zk_layer_e   layer;
    zk_epoch_t   epoch;
    logic        impulse;
    logic        valid;
  } zk_tag_t;

  // tag downstream of the delay lines
  typedef struct packed {
    zk_layer_e layer;
    logic      frame_start;
    zk_frame_t frame;
    zk_epoch_t epoch;
    logic      valid;
  } zk_btag_t;

  // time-domain stream from zk_sync to zk_fft, one FFT window per symbol
  typedef struct packed {
    logic                     symbol_start;
    logic                     impulse;
    logic signed [SAMPLE_W:0] window_move;
  } zk_td_tag_t;

  // packet byte stream from zk_rs to zk_ts
  typedef struct packed {
    zk_layer_e layer;
    logic      packet_start;
    logic      packet_end;
    logic      frame_start;
    zk_frame_t frame;
    zk_skip_t  skip;
    zk_epoch_t epoch;
    logic      error;
  } zk_pkt_tag_t;

  // one trellis step of depunctured soft bits, 0 is an erasure
  typedef struct packed {
    zk_llr_t g1;
    zk_llr_t g2;
  } zk_llr_pair_t;

  // parameter sets
  typedef struct packed {
    zk_mod_e    modulation;
    zk_rate_e   rate;
    logic [1:0] interleave;
    logic [3:0] segments;
  } zk_layer_param_t;

  // partial is the transmitted flag, partial_rx the receive choice of a published set
  typedef struct packed {
    logic                             partial_rx;
    logic                             partial;
    zk_layer_param_t [LAYERS_MAX-1:0] layer;
  } zk_param_set_t;

  // inter-segment interleaving spreads every layer of the coherent group over all of its
  // segments, so a group of more than one modulation needs one cell scale (segment 0 is a
  // group of its own under the partial flag)
  // the rates, interleaving lengths and receive choice of the set are not read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic coherent_group_mixed(input zk_param_set_t set);
    /* verilator lint_on UNUSEDSIGNAL */
    logic seen;
    logic mixed;
    zk_mod_e first;
    seen  = 1'b0;
    mixed = 1'b0;
    first = MOD_QPSK;
    for (int index = 0; index < LAYERS_MAX; index++) begin
      if (!(set.partial && index == 0) && set.layer[index].segments != '0 &&
          (set.layer[index].modulation == MOD_QPSK || set.layer[index].modulation == MOD_16QAM ||
           set.layer[index].modulation == MOD_64QAM)) begin
        if (seen && set.layer[index].modulation != first) mixed = 1'b1;
        if (!seen) first = set.layer[index].modulation;
        seen = 1'b1;
      end
    end
    return mixed;
  endfunction

  // table bus
  typedef enum logic [3:0] {
    TABLE_CARRIER_RAND = 4'd0,
    TABLE_PILOT_POS    = 4'd1,
    TABLE_PILOT_REF    = 4'd2,
    TABLE_TDI_DELAY    = 4'd3,
    TABLE_QAM64_DELAY  = 4'd4,
    TABLE_DQPSK_MAP    = 4'd5,
    TABLE_TMCC_CODES   = 4'd6,
    TABLE_ED_SEED      = 4'd7,
    TABLE_SLOT_MAP     = 4'd8
  } zk_table_e;

  localparam int TABLE_INDEX_W = 16;

  // held by zk_regs from request until the owner's ack
  typedef struct packed {
    logic                     valid;
    logic                     write;
    zk_table_e                table_id;
    logic [TABLE_INDEX_W-1:0] index;
    logic [31:0]              wdata;
  } zk_tbus_req_t;

  // ack is high for one cycle, with rdata and err valid in that cycle
  typedef struct packed {
    logic        ack;
    logic        err;
    logic [31:0] rdata;
  } zk_tbus_rsp_t;

  localparam zk_tbus_rsp_t TBUS_RSP_IDLE = '{ack: 1'b0, err: 1'b0, rdata: '0};

endpackage
