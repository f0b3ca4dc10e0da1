package zk_build_pkg;

  // two layers sharing a pool of two places, so layer C is one the build does not have
  localparam bit SMALL_BUILD = 1'b1;
  localparam int SEGMENTS = 1;
  localparam int LAYERS = 2;
  localparam int FFT_LOG2_MAX = 10;
  localparam int FFT_LOG2_MIN = 8;
  localparam int CLOCKS_PER_SAMPLE = 384;
  localparam int TDI_BANKS = 2;
  localparam int TDI_BANK_CELLS = 65536;
  localparam int VIT_BUTTERFLIES = 1;
  localparam int VIT_WARMUP_STEPS = 64;
  localparam int VIT_DECODED_STEPS = 1024;
  localparam int VIT_TAIL_STEPS = 64;
  localparam int VIT_RING_STEPS = 4096;
  localparam int TS_QUEUE_PACKETS = 1;
  localparam int SLOT_SAMPLES = 51;

endpackage
