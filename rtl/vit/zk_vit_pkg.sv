package zk_vit_pkg;

  import zk_pkg::*;

  localparam int VIT_LAYERS = zk_build_pkg::LAYERS;
  localparam int VIT_BUTTERFLIES = zk_build_pkg::VIT_BUTTERFLIES;
  localparam int VIT_LAYER_IDX_W = (VIT_LAYERS > 1) ? $clog2(VIT_LAYERS) : 1;

  // trellis
  localparam int VIT_STATES = 64;
  localparam int VIT_STATE_W = 6;
  localparam int VIT_METRIC_W = 8;
  localparam int VIT_BM_W = 4;
  localparam int VIT_COST_W = 3;
  localparam logic [6:0] VIT_G1 = 7'o171;
  localparam logic [6:0] VIT_G2 = 7'o133;

  // block structure
  localparam int VIT_WARMUP_STEPS = zk_build_pkg::VIT_WARMUP_STEPS;
  localparam int VIT_DECODED_STEPS = zk_build_pkg::VIT_DECODED_STEPS;
  localparam int VIT_TAIL_STEPS = zk_build_pkg::VIT_TAIL_STEPS;
  localparam int VIT_BLOCK_STEPS = VIT_WARMUP_STEPS + VIT_DECODED_STEPS + VIT_TAIL_STEPS;
  localparam int VIT_SURV_WORDS = VIT_DECODED_STEPS + VIT_TAIL_STEPS;
  localparam int VIT_STEP_W = $clog2(VIT_BLOCK_STEPS);
  localparam int VIT_SURV_ADDR_W = $clog2(VIT_SURV_WORDS);
  localparam int VIT_BLOCK_BYTES = VIT_DECODED_STEPS / 8;
  localparam int VIT_BYTE_IDX_W = $clog2(VIT_BLOCK_BYTES);

  // per-layer ring
  localparam int VIT_RING_STEPS = zk_build_pkg::VIT_RING_STEPS;
  localparam int VIT_RING_ADDR_W = $clog2(VIT_RING_STEPS);
  localparam int VIT_COUNT_W = VIT_RING_ADDR_W + 1;

  typedef logic [VIT_STATE_W-1:0] zk_vit_state_t;
  typedef logic [VIT_METRIC_W-1:0] zk_vit_metric_t;
  typedef logic [VIT_BM_W-1:0] zk_vit_bm_t;
  typedef logic [VIT_STEP_W-1:0] zk_vit_step_t;
  typedef logic [VIT_BYTE_IDX_W-1:0] zk_vit_byte_idx_t;

  // what travels with a block from launch to the output buffer, with the survivor address of
  // its last step and its last byte, which are shorter only at the end of a stream
  typedef struct packed {
    zk_layer_e                  layer;
    logic [VIT_SURV_ADDR_W-1:0] last_addr;
    zk_vit_byte_idx_t           last_byte;
    logic                       mark_valid;
    zk_vit_byte_idx_t           mark_byte;
    zk_epoch_t                  mark_epoch;
    zk_frame_t                  mark_frame;
    zk_epoch_t                  epoch;
    zk_frame_t                  frame;
  } zk_vit_block_t;

  // modulo-256 metric order
  function automatic logic metric_less(input zk_vit_metric_t a, input zk_vit_metric_t b);
    zk_vit_metric_t diff;
    diff = a - b;
    return diff[VIT_METRIC_W-1];
  endfunction

  // cost of a coded bit under an llr, positive llr favours 0
  function automatic logic [VIT_COST_W-1:0] bit_cost(input zk_llr_t llr, input logic coded);
    logic [LLR_W-1:0] raw;
    logic [VIT_COST_W-1:0] magnitude;
    raw = unsigned'(llr);
    magnitude = raw[LLR_W-1] ? VIT_COST_W'(~raw + 1'b1) : VIT_COST_W'(raw);
    return (coded ^ raw[LLR_W-1]) ? magnitude : '0;
  endfunction

endpackage
