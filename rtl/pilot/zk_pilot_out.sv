module zk_pilot_out
  import zk_pkg::*;
  import zk_pilot_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_issue,
    output logic                    o_can_issue,
    output logic                    o_idle,
    input  logic                    i_valid,
    input  zk_cplx_t                i_rdata,
    input  zk_tag_t                 i_tag,
    input  logic signed  [     7:0] i_exp,
    input  logic                    i_flip,
    input  logic                    i_tm,
    input  logic         [     1:0] i_code_coh,
    input  logic         [     1:0] i_code_dif,
    input  logic         [     7:0] i_seq,
    input  logic                    i_close,
    input  logic signed  [FD_W-1:0] i_w_re,
    input  logic signed  [FD_W-1:0] i_w_im,
    output logic                    o_fd_valid,
    input  logic                    i_fd_ready,
    output zk_cplx_t                o_fd_data,
    output zk_tag_t                 o_fd_tag,
    output logic signed  [     7:0] o_fd_exp,
    output logic                    o_tm_valid,
    input  logic                    i_tm_ready,
    output zk_pilot_tm_t            o_tm_item
);

  localparam int MUL_W = 2 * FD_W;
  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int FD_ENTRY_W = $bits(zk_cplx_t) + $bits(zk_tag_t) + 8;
  localparam int TM_ENTRY_W = $bits(zk_pilot_tm_t);

  typedef struct packed {
    zk_tag_t tag;
    logic signed [7:0] exp;
    logic flip;
    logic tm;
    logic [1:0] code_coh;
    logic [1:0] code_dif;
    logic [7:0] seq;
  } side_t;

  // valid at stages 2 to 5
  logic [3:0] valid_r;
  logic [3:0] inflight_r;
  logic push;
  assign push = valid_r[3];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      inflight_r <= '0;
    end else begin
      if (i_valid || (valid_r != '0)) begin
        valid_r <= {valid_r[2:0], i_valid};
      end
      if (i_issue || push) begin
        inflight_r <= inflight_r + 4'(i_issue) - 4'(push);
      end
    end
  end

  side_t side_r[4];
  zk_cplx_t y_r;
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      y_r <= i_rdata;
      side_r[0] <= '{
          tag: i_tag,
          exp: i_exp,
          flip: i_flip,
          tm: i_tm,
          code_coh: i_code_coh,
          code_dif: i_code_dif,
          seq: i_seq
      };
    end
    for (int stage = 1; stage < 4; stage++) begin
      if (valid_r[stage-1]) begin
        side_r[stage] <= side_r[stage-1];
      end
    end
  end

  // CPE derotation
  logic signed [MUL_W-1:0] rr_r;
  logic signed [MUL_W-1:0] ii_r;
  logic signed [MUL_W-1:0] ri_r;
  logic signed [MUL_W-1:0] ir_r;
  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      rr_r <= y_r.re * i_w_re;
      ii_r <= y_r.im * i_w_im;
      ri_r <= y_r.re * i_w_im;
      ir_r <= y_r.im * i_w_re;
    end
  end

  logic signed [PROD_W-1:0] v_re_r;
  logic signed [PROD_W-1:0] v_im_r;
  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      v_re_r <= PROD_W'(rr_r) - PROD_W'(ii_r);
      v_im_r <= PROD_W'(ri_r) + PROD_W'(ir_r);
    end
  end

  function automatic logic signed [FD_W-1:0] round_sat(input logic signed [PROD_W-1:0] value);
    logic signed [PROD_W-1:0] shifted;
    logic signed [  FD_W-1:0] result;
    shifted = (value + PROD_W'(8192)) >>> 14;
    if (shifted > PROD_W'(32767)) begin
      result = 16'sd32767;
    end else if (shifted < -PROD_W'(32768)) begin
      result = -16'sd32768;
    end else begin
      result = FD_W'(shifted);
    end
    return result;
  endfunction

  function automatic logic signed [FD_W-1:0] negate(input logic signed [FD_W-1:0] value);
    return (value == -16'sd32768) ? 16'sd32767 : -value;
  endfunction

  zk_cplx_t o_r;
  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      o_r.re <= round_sat(v_re_r);
      o_r.im <= round_sat(v_im_r);
    end
  end

  // pilot sign
  zk_cplx_t signed_value;
  always_comb begin
    signed_value = o_r;
    if (side_r[3].flip) begin
      signed_value.re = negate(o_r.re);
      signed_value.im = negate(o_r.im);
    end
  end

  // output FIFOs
  logic [COUNT_W-1:0] fd_count;
  logic [COUNT_W-1:0] tm_count;
  logic [FD_ENTRY_W-1:0] fd_entry;
  logic [FD_ENTRY_W-1:0] fd_head;
  zk_pilot_tm_t tm_entry;
  logic [TM_ENTRY_W-1:0] tm_head;
  logic tm_push;

  assign fd_entry = {signed_value, side_r[3].tag, side_r[3].exp};

  always_comb begin
    tm_entry = '0;
    tm_push  = 1'b0;
    if (push && side_r[3].tm) begin
      tm_push = 1'b1;
      tm_entry.value = signed_value;
      tm_entry.carrier = side_r[3].tag.carrier;
      tm_entry.segment = side_r[3].tag.segment;
      tm_entry.code_coh = side_r[3].code_coh;
      tm_entry.code_dif = side_r[3].code_dif;
      tm_entry.symbol = side_r[3].tag.symbol;
      tm_entry.seq = side_r[3].seq;
      tm_entry.impulse = side_r[3].tag.impulse;
    end else if (i_close) begin
      tm_push = 1'b1;
      tm_entry.symbol = i_tag.symbol;
      tm_entry.seq = i_seq;
      tm_entry.impulse = i_tag.impulse;
      tm_entry.last = 1'b1;
    end
  end

  zk_pilot_fifo #(
      .WIDTH(FD_ENTRY_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_data (fd_entry),
      .o_valid(o_fd_valid),
      .i_ready(i_fd_ready),
      .o_data (fd_head),
      .o_count(fd_count)
  );

  zk_pilot_fifo #(
      .WIDTH(TM_ENTRY_W),
      .DEPTH(FIFO_DEPTH)
  ) u_tm_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (tm_push),
      .i_data (tm_entry),
      .o_valid(o_tm_valid),
      .i_ready(i_tm_ready),
      .o_data (tm_head),
      .o_count(tm_count)
  );

  assign {o_fd_data, o_fd_tag, o_fd_exp} = fd_head;
  assign o_tm_item = tm_head;

  // room for everything in flight plus the closing item
  localparam logic [5:0] ROOM = 6'(unsigned'(FIFO_DEPTH));
  assign o_can_issue = (6'(fd_count) + 6'(inflight_r) < ROOM) &&
      (6'(tm_count) + 6'(inflight_r) + 6'd1 < ROOM);
  assign o_idle = (inflight_r == '0) && (valid_r == '0);

`ifndef SYNTHESIS
  a_close_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_close |-> !push);
  a_inflight_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r <= 4'd8);
`endif

endmodule
