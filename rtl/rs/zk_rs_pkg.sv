package zk_rs_pkg;

  import zk_pkg::*;

  // code geometry
  localparam int RS_T = 8;
  localparam int RS_PARITY = 2 * RS_T;
  localparam int RS_N = RS_PACKET_BYTES;
  localparam int RS_SHORTENED = 255 - RS_N;
  localparam int POS_W = 8;

  // byte interleaver
  localparam int BRANCHES = 12;
  localparam int BRANCH_UNIT = 17;
  localparam int BRANCH_W = 4;
  localparam int DEINT_DEPTH = BRANCH_UNIT * BRANCHES * (BRANCHES - 1) / 2;
  localparam int DEINT_ADDR_W = $clog2(DEINT_DEPTH);
  localparam int DEINT_PTR_W = 8;

  // packet ring of two packets, sync byte and parity are not stored
  localparam int STORED_LAST = TS_PACKET_BYTES - 1;
  localparam int RING_PACKETS = 2;
  localparam int RING_DEPTH = RING_PACKETS * STORED_LAST;
  localparam int RING_ADDR_W = $clog2(RING_DEPTH);
  localparam int RING_COUNT_W = RING_ADDR_W + 1;

  // sync lock
  localparam logic [7:0] SYNC_BYTE = 8'h47;
  localparam int LOCK_IN = 3;
  localparam int LOCK_OUT = 4;
  localparam int SYNC_TOLERANCE = 1;
  // codewords that pass before every branch of the delay line is filled
  localparam int FILL_PACKETS = BRANCHES - 1;

  // energy dispersal
  localparam int PRBS_W = 15;

  // chien root count
  localparam int CHIEN_LANES = 17;
  localparam int CHIEN_STEPS = RS_N / CHIEN_LANES;

  typedef logic [7:0] gf_t;
  typedef gf_t [RS_PARITY-1:0] syndromes_t;
  typedef gf_t [RS_T:0] locator_t;
  typedef gf_t [RS_T-1:0] evaluator_t;

  typedef enum logic [1:0] {
    LOCK_HUNT   = 2'd0,
    LOCK_VERIFY = 2'd1,
    LOCK_HELD   = 2'd2
  } lock_state_e;

  // what travels with a codeword from its sync byte to the output
  typedef struct packed {
    logic      frame_first;
    zk_frame_t frame;
    zk_skip_t  skip;
    zk_epoch_t epoch;
  } cw_meta_t;

  // deinterleaved byte with its flags
  typedef struct packed {
    logic [1:0] layer;
    logic       run;
    logic       advance;
    logic       first;
    logic       last;
    logic       store;
    logic       prbs_reset;
    cw_meta_t   meta;
    logic [7:0] data;
  } rs_byte_t;

  // descrambled byte of a decoded codeword
  typedef struct packed {
    logic [1:0] layer;
    logic       first;
    logic       last;
    logic       store;
    cw_meta_t   meta;
    logic [7:0] data;
  } rs_clear_t;

  // GF(256) with x^8 + x^4 + x^3 + x^2 + 1
  localparam logic [7:0] GF_REDUCE = 8'h1d;

  function automatic gf_t gf_xtime(input gf_t a);
    return {a[6:0], 1'b0} ^ (a[7] ? GF_REDUCE : 8'h00);
  endfunction

  function automatic gf_t gf_mul(input gf_t a, input gf_t b);
    gf_t product;
    gf_t shifted;
    product = '0;
    shifted = a;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      product = product ^ (shifted & {8{b[bit_index]}});
      shifted = gf_xtime(shifted);
    end
    return product;
  endfunction

  function automatic logic [254:0][7:0] gf_power_table();
    logic [254:0][7:0] table_value;
    gf_t power;
    power = 8'h01;
    for (int exponent = 0; exponent < 255; exponent++) begin
      table_value[exponent] = power;
      power = gf_xtime(power);
    end
    return table_value;
  endfunction

  localparam logic [254:0][7:0] GF_POWER = gf_power_table();

  // alpha^n for constant operands, any n
  function automatic gf_t gf_alpha(input int n);
    int exponent;
    exponent = n % 255;
    if (exponent < 0) exponent = exponent + 255;
    return GF_POWER[exponent];
  endfunction

  function automatic gf_t gf_xtime_inverse(input gf_t a);
    return a[0] ? ((a ^ GF_REDUCE) >> 1) | 8'h80 : a >> 1;
  endfunction

  // alpha^i and alpha^-i walked together, zero maps to zero
  function automatic logic [255:0][7:0] gf_inverse_table();
    logic [255:0][7:0] table_value;
    gf_t power;
    gf_t inverse;
    table_value = '0;
    power = 8'h01;
    inverse = 8'h01;
    for (int exponent = 0; exponent < 255; exponent++) begin
      table_value[power] = inverse;
      power = gf_xtime(power);
      inverse = gf_xtime_inverse(inverse);
    end
    return table_value;
  endfunction

  localparam logic [255:0][7:0] GF_INVERSE = gf_inverse_table();

  // eight steps of 1 + x^14 + x^15, state[14] is register 1, first output bit in bit 7
  function automatic logic [7:0] prbs_byte(input logic [PRBS_W-1:0] state);
    logic [PRBS_W-1:0] shift;
    logic [7:0] bits;
    shift = state;
    for (int bit_index = 7; bit_index >= 0; bit_index--) begin
      bits[bit_index] = shift[1] ^ shift[0];
      shift = {bits[bit_index], shift[PRBS_W-1:1]};
    end
    return bits;
  endfunction

  function automatic logic [PRBS_W-1:0] prbs_advance(input logic [PRBS_W-1:0] state);
    logic [PRBS_W-1:0] shift;
    shift = state;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      shift = {shift[1] ^ shift[0], shift[PRBS_W-1:1]};
    end
    return shift;
  endfunction

  function automatic logic [7:0] bit_distance(input logic [7:0] a, input logic [7:0] b);
    logic [7:0] count;
    count = '0;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      count = count + 8'(a[bit_index] ^ b[bit_index]);
    end
    return count;
  endfunction

  // base address and length of each deinterleaver branch, branch j delays 17 x (11 - j) bytes
  function automatic int unsigned branch_length(input int branch);
    return unsigned'(BRANCH_UNIT * (BRANCHES - 1 - branch));
  endfunction

  function automatic int unsigned branch_base(input int branch);
    int unsigned base;
    base = 0;
    for (int lower = 0; lower < branch; lower++) base = base + branch_length(lower);
    return base;
  endfunction

endpackage
