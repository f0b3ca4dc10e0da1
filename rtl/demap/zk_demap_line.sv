module zk_demap_line
  import zk_pkg::*;
  import zk_demap_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,

    // cells with their soft bits
    input  logic                               i_valid,
    output logic                               o_ready,
    // the dqpsk reference flag was used by the soft stages
    /* verilator lint_off UNUSEDSIGNAL */
    input  zk_demap_item_t                     i_item,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               i_live,
    input  zk_llr_t        [CELL_BITS_MAX-1:0] i_llr,

    input logic [DEMAP_LAYERS-1:0] i_restart,
    input zk_line_layout_t i_qam64_layout,

    // output buffer credit
    input logic [OUT_COUNT_W-1:0] i_out_count,
    input logic                   i_bit_done,

    // deinterleaved cell to the depuncturer
    output logic                         o_load,
    input  logic                         i_free,
    output zk_btag_t                     o_tag,
    output zk_rate_e                     o_rate,
    output logic     [  CELL_BITS_W-1:0] o_count,
    output logic                         o_stop,
    output logic                         o_live,
    output zk_llr_t  [CELL_BITS_MAX-1:0] o_bits,
    output logic                         o_busy
);

  localparam int BRANCH_W = $clog2(CELL_BITS_MAX);

  typedef logic [CELL_BITS_MAX-1:0][LINE_ADDR_W-1:0] addresses_t;

  // layer of the incoming cell and its line context
  logic [DEMAP_LAYER_W-1:0] layer_in;
  zk_demap_line_ctx_t ctx_r[DEMAP_LAYERS];
  zk_demap_line_ctx_t ctx;
  zk_line_layout_t layout;
  logic [CELL_BITS_W-1:0] bits_in;
  logic [CELL_BITS_MAX-1:0] delayed_in;
  logic [CELL_BITS_MAX-1:0] readable_in;
  addresses_t addresses_in;
  zk_demap_line_ctx_t ctx_nxt;

  assign layer_in = DEMAP_LAYER_W'(i_item.tag.layer);
  // the end-of-stream marker takes one place in the buffer and no line
  assign bits_in = i_item.stop ? CELL_BITS_W'(1) : cell_bits(i_item.modulation);
  assign layout = (i_item.modulation == MOD_64QAM) ? i_qam64_layout : fixed_layout(
      i_item.modulation
  );

  always_comb begin
    ctx = '0;
    for (int index = 0; index < DEMAP_LAYERS; index++) begin
      if (int'(layer_in) == index && !i_item.start) begin
        ctx = ctx_r[index];
      end
    end
  end

  // branch addresses, erasure of unfilled entries and pointer steps
  logic pointers_ok;

  always_comb begin
    pointers_ok  = 1'b1;
    delayed_in   = '0;
    readable_in  = '0;
    addresses_in = '0;
    ctx_nxt      = ctx;
    ctx_nxt.fill = (int'(ctx.fill) == LINE_FULL) ? ctx.fill : ctx.fill + 1'b1;
    for (int index = 0; index < CELL_BITS_MAX; index++) begin
      if (!i_item.stop && index < int'(bits_in) && layout[index].length != '0) begin
        delayed_in[index] = 1'b1;
        pointers_ok = pointers_ok && (ctx.pointer[index] < layout[index].length);
        readable_in[index] = (ctx.fill >= layout[index].length);
        addresses_in[index] = layout[index].base + LINE_ADDR_W'(ctx.pointer[index]);
        ctx_nxt.pointer[index] = (ctx.pointer[index] + 1'b1 == layout[index].length) ? '0 :
            ctx.pointer[index] + 1'b1;
      end
    end
  end

  // stage registers
  logic busy_r;
  zk_btag_t tag_r;
  zk_rate_e rate_r;
  logic stop_r;
  logic live_r;
  zk_llr_t [CELL_BITS_MAX-1:0] llr_r;
  zk_llr_t [CELL_BITS_MAX-1:0] old_r;
  logic [CELL_BITS_W-1:0] bits_r;
  logic [CELL_BITS_MAX-1:0] delayed_r;
  logic [CELL_BITS_MAX-1:0] readable_r;
  logic [CELL_BITS_MAX-1:0] todo_r;
  addresses_t addresses_r;
  logic write_phase_r;
  logic [DEMAP_LAYER_W-1:0] layer_r;
  logic [RESERVE_W-1:0] reserve_r;

  logic take;
  logic credit_ok;
  logic [CELL_BITS_MAX-1:0] todo;
  logic [CELL_BITS_MAX-1:0] branch_hot;
  logic [BRANCH_W-1:0] branch;
  logic finishing;
  logic restart_here;

  assign restart_here = i_restart[layer_r];
  assign todo = live_r ? todo_r : '0;

  // lowest branch still to do
  always_comb begin
    branch = '0;
    for (int index = CELL_BITS_MAX - 1; index >= 0; index--) begin
      if (todo[index]) begin
        branch = BRANCH_W'(unsigned'(index));
      end
    end
  end

  assign branch_hot = (todo != '0) ? (CELL_BITS_MAX'(1) << branch) : '0;
  assign finishing = busy_r && ((todo & ~(write_phase_r ? branch_hot : '0)) == '0);
  // every bit loaded makes at most one step, so the buffer has room for the cell
  assign credit_ok = (int'(i_out_count) + int'(reserve_r) + int'(bits_r)) <= OUT_DEPTH;
  assign o_load = finishing && i_free && credit_ok;

  assign o_ready = !busy_r || o_load;
  assign o_busy  = busy_r;
  assign take = i_valid && o_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else if (take || o_load) begin
      busy_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      tag_r       <= i_item.tag;
      rate_r      <= i_item.rate;
      stop_r      <= i_item.stop;
      layer_r     <= layer_in;
      llr_r       <= i_llr;
      bits_r      <= bits_in;
      delayed_r   <= delayed_in;
      readable_r  <= readable_in;
      addresses_r <= addresses_in;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      live_r <= i_live && !i_restart[layer_in];
    end else if (busy_r && restart_here) begin
      live_r <= 1'b0;
    end
  end

  // read and then write each delayed branch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      todo_r <= '0;
      write_phase_r <= 1'b0;
    end else if (take) begin
      todo_r <= delayed_in;
      write_phase_r <= 1'b0;
    end else if (todo != '0) begin
      write_phase_r <= !write_phase_r;
      if (write_phase_r) begin
        todo_r <= todo_r & ~branch_hot;
      end
    end
  end

  for (genvar layer = 0; layer < DEMAP_LAYERS; layer++) begin : g_ctx
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ctx_r[layer] <= '0;
      end else if (take && i_live && !i_item.stop && int'(layer_in) == layer) begin
        ctx_r[layer] <= ctx_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserve_r <= '0;
    end else if (o_load || i_bit_done) begin
      reserve_r <= reserve_r + (o_load ? RESERVE_W'(bits_r) : '0) - RESERVE_W'(i_bit_done);
    end
  end

  // line rams
  logic [LLR_W-1:0] rdata[DEMAP_LAYERS];
  logic [LLR_W-1:0] line_old;

  for (genvar layer = 0; layer < DEMAP_LAYERS; layer++) begin : g_line
    logic access;
    assign access = i_rst_n && (todo != '0) && (int'(layer_r) == layer);

    zk_spram #(
        .DEPTH(LINE_DEPTH),
        .WIDTH(LLR_W)
    ) u_line (
        .i_clk  (i_clk),
        .i_test_mode(i_test_mode),
        .i_ce   (access),
        .i_we   (write_phase_r),
        .i_addr (addresses_r[branch]),
        .i_wdata(unsigned'(llr_r[branch])),
        .o_rdata(rdata[layer]),
        .i_sleep(1'b0)
    );
  end

  always_comb begin
    line_old = '0;
    for (int index = 0; index < DEMAP_LAYERS; index++) begin
      if (int'(layer_r) == index) begin
        line_old = rdata[index];
      end
    end
  end

  // the entry read comes back during the write of its branch
  zk_llr_t [CELL_BITS_MAX-1:0] old_now;

  always_comb begin
    old_now = old_r;
    if (write_phase_r && todo != '0) begin
      old_now[branch] = signed'(line_old);
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_phase_r && todo != '0) begin
      old_r[branch] <= signed'(line_old);
    end
  end

  // deinterleaved bits: delayed branches from the line, the rest direct
  always_comb begin
    for (int index = 0; index < CELL_BITS_MAX; index++) begin
      if (!delayed_r[index]) begin
        o_bits[index] = llr_r[index];
      end else if (readable_r[index]) begin
        o_bits[index] = old_now[index];
      end else begin
        o_bits[index] = '0;
      end
    end
  end

  assign o_tag   = tag_r;
  assign o_rate  = rate_r;
  assign o_count = bits_r;
  assign o_stop  = stop_r;
  assign o_live  = live_r && !restart_here;

`ifndef SYNTHESIS
  a_reserve_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(i_out_count) + int'(reserve_r) <= OUT_DEPTH);
  a_pointer_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take && i_live && !i_item.stop) |-> pointers_ok);
  a_address_in_ram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (todo != '0) |-> (int'(addresses_r[branch]) < LINE_DEPTH));
`endif

endmodule
