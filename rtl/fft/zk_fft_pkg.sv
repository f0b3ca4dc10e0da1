package zk_fft_pkg;

  import zk_build_pkg::*;

  localparam int FFT_ADDR_W = FFT_LOG2_MAX;
  localparam int FFT_EXP_W = 8;
  localparam int FFT_BITS_W = 15;
  localparam int FFT_SHIFT_W = 5;
  localparam int FFT_LOG2_W = 4;
  localparam int FFT_TWIDDLE_W = 16;
  localparam int FFT_CIRCLE_W = 13;
  localparam int FFT_JOINT_W = FFT_CIRCLE_W - 2;
  localparam int FFT_MARGIN_W = 6;
  localparam int FFT_BUFFERS = 3;

  // job sizes as log2 of N over the job size
  localparam logic [FFT_LOG2_W-1:0] JOB_LOG2 = 4'd2;
  localparam logic [FFT_LOG2_W-1:0] JOB_NARROW_LOG2 = 4'd5;

  typedef logic [FFT_ADDR_W-1:0] zk_fft_addr_t;
  typedef logic signed [FFT_EXP_W-1:0] zk_fft_exp_t;
  typedef logic [FFT_LOG2_W-1:0] zk_fft_log2_t;
  typedef logic [1:0] zk_fft_buf_t;

  // 32-bit buffer word
  typedef struct packed {
    logic signed [15:0] re;
    logic signed [15:0] im;
  } zk_fft_word_t;

  // magnitude bits of a 16-bit part for block scaling
  function automatic logic [FFT_BITS_W-1:0] word_bits(input logic signed [15:0] value);
    return value[FFT_BITS_W-1:0] ^ {FFT_BITS_W{value[15]}};
  endfunction

  // log2 of the symbol FFT size in this build
  function automatic zk_fft_log2_t symbol_log2(input logic [1:0] mode);
    zk_fft_log2_t log2;
    case (mode)
      2'd0: log2 = zk_fft_log2_t'(FFT_LOG2_MIN);
      2'd1: log2 = zk_fft_log2_t'(FFT_LOG2_MIN + 1);
      default: log2 = zk_fft_log2_t'(FFT_LOG2_MIN + 2);
    endcase
    return log2;
  endfunction

  // address of a bin after the decimation-in-frequency passes
  function automatic zk_fft_addr_t digit_reverse(input zk_fft_addr_t bin, input zk_fft_log2_t log2);
    zk_fft_addr_t addr;
    int radix4;
    addr   = '0;
    radix4 = int'(log2[FFT_LOG2_W-1:1]);
    for (int digit = 0; digit < FFT_ADDR_W / 2; digit++) begin
      if (digit < radix4) begin
        addr[int'(log2)-2-2*digit+:2] = bin[2*digit+:2];
      end
    end
    if (log2[0]) begin
      addr[0] = bin[int'(log2)-1];
    end
    return addr;
  endfunction

endpackage
