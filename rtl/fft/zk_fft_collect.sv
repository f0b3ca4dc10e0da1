module zk_fft_collect
  import zk_pkg::*;
  import zk_fft_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_enable,
    input  zk_mode_e                        i_mode,
    input  logic                            i_prune,
    input  logic         [FFT_MARGIN_W-1:0] i_margin,
    input  logic                            i_td_valid,
    input  zk_sample_t                      i_td_data,
    input  zk_td_tag_t                      i_td_tag,
    output logic                            o_wr_en,
    output zk_fft_addr_t                    o_wr_addr,
    output zk_fft_word_t                    o_wr_data,
    output logic                            o_complete,
    output zk_mode_e                        o_mode,
    output logic                            o_prune,
    output logic         [FFT_MARGIN_W-1:0] o_margin,
    output logic         [  FFT_BITS_W-1:0] o_bits,
    output logic                            o_impulse,
    output logic signed  [      SAMPLE_W:0] o_move,
    output logic                            o_busy
);

  logic open_r;
  zk_fft_addr_t count_r;
  zk_fft_addr_t last_count;
  zk_mode_e mode_r;
  logic prune_r;
  logic [FFT_MARGIN_W-1:0] margin_r;
  logic [FFT_BITS_W-1:0] bits_r;
  logic impulse_r;
  logic signed [SAMPLE_W:0] move_r;
  logic wr_en_r;
  zk_fft_addr_t wr_addr_r;
  zk_fft_word_t wr_data_r;
  logic complete_r;
  logic start;
  logic take;
  logic last;
  logic window_en;
  logic sample_en;
  logic [FFT_BITS_W-1:0] sample_bits;

  assign start = i_enable && i_td_valid && i_td_tag.symbol_start;
  assign take = i_enable && i_td_valid && open_r && !i_td_tag.symbol_start;
  assign last_count = ~({FFT_ADDR_W{1'b1}} << symbol_log2(mode_r));
  assign last = take && (count_r == last_count);
  assign sample_en = start || take;
  assign window_en = sample_en || wr_en_r || (open_r && !i_enable);

  function automatic logic [FFT_BITS_W-1:0] magnitude(input logic signed [SAMPLE_W-1:0] value);
    return FFT_BITS_W'(value[SAMPLE_W-2:0] ^ {(SAMPLE_W - 1) {value[SAMPLE_W-1]}});
  endfunction

  assign sample_bits = magnitude(i_td_data.i) | magnitude(i_td_data.q);

  // window state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      wr_en_r <= 1'b0;
      complete_r <= 1'b0;
    end else if (window_en) begin
      wr_en_r <= sample_en;
      complete_r <= last;
      if (!i_enable || last) begin
        open_r <= 1'b0;
      end else if (start) begin
        open_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      count_r <= zk_fft_addr_t'(1'b1);
      mode_r <= i_mode;
      prune_r <= i_prune;
      margin_r <= i_margin;
      bits_r <= sample_bits;
      impulse_r <= i_td_tag.impulse;
      move_r <= i_td_tag.window_move;
    end else if (take) begin
      count_r <= count_r + 1'b1;
      bits_r <= bits_r | sample_bits;
      impulse_r <= impulse_r | i_td_tag.impulse;
    end
  end

  // registered buffer write
  always_ff @(posedge i_clk) begin
    if (sample_en) begin
      wr_addr_r <= start ? '0 : count_r;
      wr_data_r.re <= 16'(i_td_data.i);
      wr_data_r.im <= 16'(i_td_data.q);
    end
  end

  assign o_wr_en = wr_en_r;
  assign o_wr_addr = wr_addr_r;
  assign o_wr_data = wr_data_r;
  assign o_complete = complete_r;
  assign o_mode = mode_r;
  assign o_prune = prune_r;
  assign o_margin = margin_r;
  assign o_bits = bits_r;
  assign o_impulse = impulse_r;
  assign o_move = move_r;
  assign o_busy = wr_en_r || (open_r && !i_enable);

`ifndef SYNTHESIS
  a_complete_with_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_complete |-> o_wr_en);
`endif

endmodule
