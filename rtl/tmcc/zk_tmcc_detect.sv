module zk_tmcc_detect
  import zk_build_pkg::*;
  import zk_pkg::*;
  import zk_regs_pkg::*;
  import zk_pilot_pkg::*;
  import zk_tmcc_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_dp_rst_n,
    input  logic                                        i_test_mode,
    input  logic                                        i_tm_valid,
    output logic                                        o_tm_ready,
    input  zk_pilot_tm_t                                i_tm_item,
    input  zk_tmcc_layout_e       [CHOICE_SEGMENTS-1:0] i_layout,
    output logic                                        o_symbol_valid,
    output zk_tmcc_symbol_t                             o_symbol,
    output zk_tmcc_segment_bits_t                       o_segment_bits,
    output logic                                        o_ac_valid,
    output zk_symbol_t                                  o_ac_symbol,
    output logic                  [     AC_COUNT_W-1:0] o_ac_count,
    output logic                  [        AC_BITS-1:0] o_ac_bits,
    output logic                                        o_busy
);

  localparam int POSITION_W = ITEM_ADDR_W + 1;
  localparam int WORD_W = CARRIER_W + 2 * FD_W;
  localparam logic [2:0] HOLD_ITEM = 3'd1;
  localparam logic [2:0] HOLD_CLOSE = 3'd4;
  localparam logic [POSITION_W-1:0] COUNT_FULL = POSITION_W'(ITEMS);
  localparam logic [AC_COUNT_W-1:0] AC_FULL = AC_COUNT_W'(AC_BITS);

  typedef struct packed {
    zk_segment_t segment;
    logic        tmcc_coh;
    logic        tmcc_dif;
    logic        ac;
    zk_symbol_t  symbol;
    logic [7:0]  seq;
    logic        last;
  } tail_t;

  // value, carrier and impulse end at stage 2
  typedef struct packed {
    zk_cplx_t    value;
    zk_carrier_t carrier;
    logic        impulse;
    tail_t       tail;
  } stage_t;

  logic rst_n;
  assign rst_n = i_rst_n && i_dp_rst_n;

  // input pacing
  logic [2:0] hold_r;
  logic [2:0] hold_nxt;
  logic       ready_r;
  logic       accept;

  assign accept = i_tm_valid && ready_r;

  always_comb begin
    hold_nxt = hold_r;
    if (accept) begin
      hold_nxt = i_tm_item.last ? HOLD_CLOSE : HOLD_ITEM;
    end else if (hold_r != '0) begin
      hold_nxt = hold_r - 3'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      hold_r  <= '0;
      ready_r <= 1'b0;
    end else if (accept || hold_r != '0 || !ready_r) begin
      hold_r  <= hold_nxt;
      ready_r <= (hold_nxt == '0);
    end
  end

  assign o_tm_ready = ready_r;

  // stage 1: position in the symbol and RAM read
  logic                    s1_valid_r;
  stage_t                  s1_r;
  logic   [POSITION_W-1:0] s1_position_r;
  logic   [POSITION_W-1:0] position_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      s1_valid_r <= 1'b0;
      position_r <= '0;
    end else begin
      s1_valid_r <= accept;
      if (accept) begin
        if (i_tm_item.last) begin
          position_r <= '0;
        end else if (position_r != COUNT_FULL) begin
          position_r <= position_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      s1_r.value <= i_tm_item.value;
      s1_r.carrier <= i_tm_item.carrier;
      s1_r.tail.segment <= i_tm_item.segment;
      s1_r.tail.tmcc_coh <= (i_tm_item.code_coh == CODE_TMCC);
      s1_r.tail.tmcc_dif <= (i_tm_item.code_dif == CODE_TMCC);
      s1_r.tail.ac <= (i_tm_item.code_coh == CODE_AC) || (i_tm_item.code_dif == CODE_AC);
      s1_r.tail.symbol <= i_tm_item.symbol;
      s1_r.tail.seq <= i_tm_item.seq;
      s1_r.impulse <= i_tm_item.impulse;
      s1_r.tail.last <= i_tm_item.last;
      s1_position_r <= position_r;
    end
  end

  // stage 2: previous value arrives, own value written
  logic                    s2_valid_r;
  stage_t                  s2_r;
  logic   [POSITION_W-1:0] s2_position_r;
  logic                    s1_stored;
  logic                    s2_stored;

  assign s1_stored = s1_valid_r && !s1_r.tail.last && (s1_position_r != COUNT_FULL);
  assign s2_stored = s2_valid_r && !s2_r.tail.last && (s2_position_r != COUNT_FULL);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_r <= s1_r;
      s2_position_r <= s1_position_r;
    end
  end

  logic                   ram_ce;
  logic                   ram_we;
  logic [ITEM_ADDR_W-1:0] ram_addr;
  logic [     WORD_W-1:0] ram_wdata;
  logic [     WORD_W-1:0] ram_rdata;

  // a stage-1 read never meets a stage-2 write because items come every second clock
  assign ram_ce = s1_stored || s2_stored;
  assign ram_we = s2_stored;
  assign ram_addr = s2_stored ? s2_position_r[ITEM_ADDR_W-1:0] : s1_position_r[ITEM_ADDR_W-1:0];
  assign ram_wdata = {s2_r.carrier, s2_r.value};

  zk_spram #(
      .DEPTH(ITEMS),
      .WIDTH(WORD_W)
  ) u_previous (
      .i_clk  (i_clk),
      .i_test_mode(i_test_mode),
      .i_ce   (ram_ce),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata),
      .i_sleep(1'b0)
  );

  // previous symbol
  logic                  prev_closed_r;
  logic [           7:0] prev_seq_r;
  logic [POSITION_W-1:0] prev_count_r;
  logic                  prev_impulse_r;
  logic                  usable;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      prev_closed_r  <= 1'b0;
      prev_seq_r     <= '0;
      prev_count_r   <= '0;
      prev_impulse_r <= 1'b0;
    end else if (s2_valid_r && s2_r.tail.last) begin
      prev_closed_r  <= 1'b1;
      prev_seq_r     <= s2_r.tail.seq;
      prev_count_r   <= s2_position_r;
      prev_impulse_r <= s2_r.impulse;
    end
  end

  assign usable = s2_stored && prev_closed_r && (s2_r.tail.seq == prev_seq_r + 8'd1) &&
      (s2_position_r < prev_count_r) && (ram_rdata[WORD_W-1-:CARRIER_W] == s2_r.carrier) &&
      !s2_r.impulse && !prev_impulse_r;

  // stage 3: operands
  logic     s3_valid_r;
  tail_t    s3_r;
  zk_cplx_t s3_value_r;
  logic     s3_usable_r;
  zk_cplx_t s3_previous_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_r <= s2_r.tail;
      s3_value_r <= s2_r.value;
      s3_usable_r <= usable;
      s3_previous_r <= ram_rdata[2*FD_W-1:0];
    end
  end

  // stage 4: products
  logic                     s4_valid_r;
  tail_t                    s4_r;
  logic                     s4_usable_r;
  logic signed [2*FD_W-1:0] s4_real_r;
  logic signed [2*FD_W-1:0] s4_imag_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_r <= s3_r;
      s4_usable_r <= s3_usable_r;
      s4_real_r <= s3_value_r.re * s3_previous_r.re;
      s4_imag_r <= s3_value_r.im * s3_previous_r.im;
    end
  end

  // stage 5: soft product, and whether the layout in use counts the item
  logic                            s5_valid_r;
  tail_t                           s5_r;
  logic                            s5_usable_r;
  logic                            s5_counted_r;
  logic signed     [PRODUCT_W-1:0] s5_product_r;
  logic signed     [     2*FD_W:0] product_full;
  zk_tmcc_layout_e                 s4_layout;

  always_comb begin
    s4_layout = LAYOUT_NONE;
    for (int segment = 0; segment < CHOICE_SEGMENTS; segment++) begin
      if (s4_r.segment == SEGMENT_W'(unsigned'(segment))) begin
        s4_layout = i_layout[segment];
      end
    end
  end

  assign product_full = (2 * FD_W + 1)'(s4_real_r) + (2 * FD_W + 1)'(s4_imag_r);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      s5_valid_r <= 1'b0;
    end else begin
      s5_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      s5_r <= s4_r;
      s5_usable_r <= s4_usable_r;
      s5_counted_r <= ((s4_layout == LAYOUT_COH) && s4_r.tmcc_coh) ||
          ((s4_layout == LAYOUT_DIF) && s4_r.tmcc_dif);
      s5_product_r <= PRODUCT_W'(product_full >>> PRODUCT_SHIFT);
    end
  end

  // combining over the carriers of a symbol
  logic signed [SUM_W-1:0] product_wide;
  logic signed [SUM_W-1:0] sum_r;
  logic                    tmcc_used_r;
  logic                    ac_used_r;
  logic                    combine;
  logic                    closing;

  assign combine = s5_valid_r && !s5_r.last;
  assign closing = s5_valid_r && s5_r.last;
  assign product_wide = SUM_W'(s5_product_r);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      sum_r       <= '0;
      tmcc_used_r <= 1'b0;
      ac_used_r   <= 1'b0;
    end else if (closing) begin
      sum_r       <= '0;
      tmcc_used_r <= 1'b0;
      ac_used_r   <= 1'b0;
    end else if (combine && s5_usable_r) begin
      if (s5_counted_r) begin
        sum_r       <= sum_r + product_wide;
        tmcc_used_r <= 1'b1;
      end
      if (s5_r.ac) begin
        ac_used_r <= 1'b1;
      end
    end
  end

  // per-segment sums under both layouts, a segment's items being contiguous
  logic                              segment_open_r;
  zk_segment_t                       segment_r;
  logic signed           [SUM_W-1:0] segment_sum_r   [2];
  logic                  [      1:0] segment_used_r;
  zk_tmcc_segment_bits_t             segment_bits_r;
  zk_tmcc_segment_bits_t             segment_flushed;
  logic                              segment_change;
  logic                  [      1:0] segment_take;

  assign segment_change  = combine && (!segment_open_r || (s5_r.segment != segment_r));
  assign segment_take[0] = combine && s5_usable_r && s5_r.tmcc_coh;
  assign segment_take[1] = combine && s5_usable_r && s5_r.tmcc_dif;

  always_comb begin
    segment_flushed = segment_bits_r;
    for (int segment = 0; segment < CHOICE_SEGMENTS; segment++) begin
      if (segment_open_r && (segment_r == SEGMENT_W'(unsigned'(segment)))) begin
        for (int layout = 0; layout < 2; layout++) begin
          segment_flushed.bit_value[layout][segment] = segment_sum_r[layout][SUM_W-1];
          segment_flushed.erased[layout][segment] = !segment_used_r[layout];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n || closing) begin
      segment_open_r <= 1'b0;
      segment_bits_r <= '{bit_value: '0, erased: '1};
    end else if (segment_change) begin
      segment_open_r <= 1'b1;
      segment_bits_r <= segment_flushed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (segment_change) begin
      segment_r <= s5_r.segment;
      for (int layout = 0; layout < 2; layout++) begin
        segment_sum_r[layout]  <= '0;
        segment_used_r[layout] <= segment_take[layout];
        if (segment_take[layout]) begin
          segment_sum_r[layout] <= product_wide;
        end
      end
    end else if (combine) begin
      for (int layout = 0; layout < 2; layout++) begin
        if (segment_take[layout]) begin
          segment_sum_r[layout]  <= segment_sum_r[layout] + product_wide;
          segment_used_r[layout] <= 1'b1;
        end
      end
    end
  end

  // AC bits, cleared by the first AC item of a symbol
  logic [AC_COUNT_W-1:0] ac_count_r;
  logic [   AC_BITS-1:0] ac_bits_r;
  logic                  ac_take;

  assign ac_take = combine && s5_r.ac && (ac_count_r != AC_FULL);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      ac_count_r <= '0;
    end else if (closing) begin
      ac_count_r <= '0;
    end else if (ac_take) begin
      ac_count_r <= ac_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      ac_bits_r <= '0;
    end else if (ac_take) begin
      for (int index = 0; index < AC_BITS; index++) begin
        if (AC_COUNT_W'(unsigned'(index)) == ac_count_r) begin
          ac_bits_r[index] <= s5_usable_r && s5_product_r[PRODUCT_W-1];
        end else if (ac_count_r == '0) begin
          ac_bits_r[index] <= 1'b0;
        end
      end
    end
  end

  assign o_ac_bits = ac_bits_r;

  // symbol result
  logic                                   symbol_valid_r;
  zk_tmcc_symbol_t                        symbol_r;
  zk_tmcc_segment_bits_t                  symbol_segments_r;
  logic                                   ac_valid_r;
  zk_symbol_t                             ac_symbol_r;
  logic                  [AC_COUNT_W-1:0] ac_total_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      symbol_valid_r <= 1'b0;
      ac_valid_r     <= 1'b0;
    end else begin
      symbol_valid_r <= closing;
      ac_valid_r     <= closing && ac_used_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (closing) begin
      symbol_r.bit_value <= sum_r[SUM_W-1];
      symbol_r.erased <= !tmcc_used_r;
      symbol_r.seq <= s5_r.seq;
      symbol_r.symbol <= s5_r.symbol;
      symbol_segments_r <= segment_flushed;
      ac_symbol_r <= s5_r.symbol;
      ac_total_r <= ac_count_r;
    end
  end

  assign o_symbol_valid = symbol_valid_r;
  assign o_symbol = symbol_r;
  assign o_segment_bits = symbol_segments_r;
  assign o_ac_valid = ac_valid_r;
  assign o_ac_symbol = ac_symbol_r;
  assign o_ac_count = ac_total_r;

  // ready is low in reset, which is no work
  assign o_busy = rst_n && ((hold_r != '0) || !ready_r || s1_valid_r || s2_valid_r || s3_valid_r
      || s4_valid_r || s5_valid_r || symbol_valid_r || ac_valid_r);

`ifndef SYNTHESIS
  // stage 1 and stage 2 never both use the RAM
  assert property (@(posedge i_clk) disable iff (!rst_n) !(s1_stored && s2_stored));
  assert property (@(posedge i_clk) disable iff (!rst_n) accept |=> !o_tm_ready);
  assert property (@(posedge i_clk) disable iff (!rst_n) closing |-> !combine);
`endif

endmodule
