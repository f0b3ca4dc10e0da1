package zk_build_pkg;

  localparam bit SMALL_BUILD = 1'b0;
  localparam int SEGMENTS = 13;
  localparam int LAYERS = 3;
  localparam int FFT_LOG2_MAX = 13;
  localparam int FFT_LOG2_MIN = 11;
  localparam int CLOCKS_PER_SAMPLE = 48;
  localparam int TDI_BANKS = 16;
  localparam int TDI_BANK_CELLS = 65536;
  localparam int VIT_BUTTERFLIES = 4;
  // short blocks: warm-up 8, decoded 16, tail 8, ring of 64 steps
  localparam int VIT_WARMUP_STEPS = 8;
  localparam int VIT_DECODED_STEPS = 16;
  localparam int VIT_TAIL_STEPS = 8;
  localparam int VIT_RING_STEPS = 64;
  localparam int TS_QUEUE_PACKETS = 64;
  localparam int SLOT_SAMPLES = 408;

endpackage
