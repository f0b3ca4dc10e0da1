module zk_demap
  import zk_pkg::*;
  import zk_demap_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,

    // cells from zk_tdi
    input  logic     i_cell_valid,
    output logic     o_cell_ready,
    input  zk_cell_t i_cell_data,
    input  zk_btag_t i_cell_tag,

    // steps to zk_vit
    output logic         o_llr_valid,
    input  logic         i_llr_ready,
    output zk_llr_pair_t o_llr_data,
    output zk_btag_t     o_llr_tag,

    input zk_param_set_t [1:0] i_param_sets,
    input logic [DEMAP_LAYERS-1:0] i_layer_restart,

    input  zk_tbus_req_t i_tbus_req,
    output zk_tbus_rsp_t o_tbus_rsp,

    output logic [DEMAP_LAYERS-1:0] o_running
);

  typedef enum logic [1:0] {
    ACT_DROP,
    ACT_STOP,
    ACT_START,
    ACT_NEXT
  } action_e;

  logic run;
  logic dp_rst_n;

  assign run = i_rst_n && i_dp_rst_n;
  assign dp_rst_n = run;

  function automatic logic restart_of(input zk_layer_e layer);
    for (int index = 0; index < DEMAP_LAYERS; index++) begin
      if (int'(layer) == index && i_layer_restart[index]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // input register
  logic in_valid_r;
  zk_cell_t in_data_r;
  zk_btag_t in_tag_r;
  logic in_live_r;
  logic in_take;
  logic in_move;

  // llr register
  logic llr_valid_r;
  zk_btag_t llr_tag_r;
  logic llr_live_r;
  zk_llr_t llr_i;
  zk_llr_t llr_q;
  logic issue;

  assign in_move = in_valid_r && (!llr_valid_r || issue);
  assign in_take = run && (!in_valid_r || in_move);
  assign o_cell_ready = in_take;

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      in_valid_r <= 1'b0;
    end else if (in_take || in_move) begin
      in_valid_r <= in_take && i_cell_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_take && i_cell_valid) begin
      in_data_r <= i_cell_data;
      in_tag_r  <= i_cell_tag;
    end
  end

  // a restart drops every accepted cell of the layer
  always_ff @(posedge i_clk) begin
    if (in_take && i_cell_valid) begin
      in_live_r <= !restart_of(i_cell_tag.layer);
    end else if (in_valid_r && restart_of(in_tag_r.layer)) begin
      in_live_r <= 1'b0;
    end
  end

  // soft bits
  zk_demap_llr u_llr (
      .i_clk  (i_clk),
      .i_en   (in_move),
      .i_cell (in_data_r),
      .i_erase(!in_tag_r.valid),
      .o_llr_i(llr_i),
      .o_llr_q(llr_q)
  );

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      llr_valid_r <= 1'b0;
    end else if (in_move || issue) begin
      llr_valid_r <= in_move;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_move) begin
      llr_tag_r  <= in_tag_r;
      llr_live_r <= in_live_r && !restart_of(in_tag_r.layer);
    end else if (llr_valid_r && restart_of(llr_tag_r.layer)) begin
      llr_live_r <= 1'b0;
    end
  end

  // layer contexts
  zk_demap_ctx_t ctx_r[DEMAP_LAYERS];
  zk_demap_ctx_t ctx;
  zk_mod_e published_mod;
  zk_rate_e published_rate;
  logic [DEMAP_LAYER_W-1:0] layer_index;
  logic layer_ok;
  logic startable;
  logic changed;
  action_e action;
  logic uses_line;
  logic credit_ok;
  logic [INTERVAL_W-1:0] wait_r;
  logic [RESERVE_W-1:0] reserve_r;
  logic [OUT_COUNT_W-1:0] out_count;
  logic bit_done;

  assign layer_index = DEMAP_LAYER_W'(llr_tag_r.layer);
  assign layer_ok = (int'(llr_tag_r.layer) < DEMAP_LAYERS);

  always_comb begin
    ctx = '0;
    published_mod = MOD_NONE;
    published_rate = RATE_NONE;
    for (int index = 0; index < DEMAP_LAYERS; index++) begin
      if (int'(llr_tag_r.layer) == index) begin
        ctx = ctx_r[index];
        published_mod = i_param_sets[llr_tag_r.epoch[0]].layer[index].modulation;
        published_rate = i_param_sets[llr_tag_r.epoch[0]].layer[index].rate;
      end
    end
  end

  assign startable = llr_tag_r.frame_start && llr_tag_r.valid &&
      (published_mod == MOD_QPSK) && rate_known(
      published_rate
  );
  assign changed = (published_mod != ctx.modulation) || (published_rate != ctx.rate);

  always_comb begin
    if (!layer_ok || !llr_live_r) begin
      action = ACT_DROP;
    end else if (!ctx.running) begin
      action = startable ? ACT_START : ACT_DROP;
    end else if (llr_tag_r.frame_start && changed) begin
      action = startable ? ACT_START : ACT_STOP;
    end else begin
      action = ACT_NEXT;
    end
  end

  assign uses_line = (action == ACT_START) || (action == ACT_NEXT);
  assign credit_ok = (int'(out_count) + int'(reserve_r) + QPSK_BITS) <= OUT_DEPTH;
  assign issue = llr_valid_r && (!uses_line || (wait_r == '0 && credit_ok));

  logic issue_line;
  logic line_filled;
  logic [LINE_PTR_W-1:0] line_pointer;

  assign issue_line   = issue && uses_line;
  assign line_filled  = (action == ACT_NEXT) && (int'(ctx.fill) == LINE_FULL);
  assign line_pointer = (action == ACT_NEXT) ? ctx.pointer : '0;

  for (genvar layer = 0; layer < DEMAP_LAYERS; layer++) begin : g_ctx
    logic mine;
    assign mine = issue && layer_ok && (int'(llr_tag_r.layer) == layer);

    always_ff @(posedge i_clk) begin
      if (!dp_rst_n) begin
        ctx_r[layer].running <= 1'b0;
      end else if (i_layer_restart[layer]) begin
        ctx_r[layer].running <= 1'b0;
      end else if (mine && action == ACT_START) begin
        ctx_r[layer].running <= 1'b1;
      end else if (mine && action == ACT_STOP) begin
        ctx_r[layer].running <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (mine && action == ACT_START) begin
        ctx_r[layer].modulation <= published_mod;
        ctx_r[layer].rate <= published_rate;
        ctx_r[layer].fill <= FILL_W'(1);
        ctx_r[layer].pointer <= LINE_PTR_W'(1);
      end else if (mine && action == ACT_NEXT) begin
        if (int'(ctx.fill) != LINE_FULL) begin
          ctx_r[layer].fill <= ctx.fill + 1'b1;
        end
        ctx_r[layer].pointer <= (int'(ctx.pointer) == LINE_FULL - 1) ? '0 : ctx.pointer + 1'b1;
      end
    end

    assign o_running[layer] = ctx_r[layer].running;
  end

  // issue spacing and output credit
  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      wait_r <= '0;
    end else if (issue_line) begin
      wait_r <= INTERVAL_W'(QPSK_INTERVAL - 1);
    end else if (wait_r != '0) begin
      wait_r <= wait_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      reserve_r <= '0;
    end else if (issue_line || bit_done) begin
      reserve_r <= reserve_r + (issue_line ? RESERVE_W'(QPSK_BITS) : '0) - RESERVE_W'(bit_done);
    end
  end

  // line stage
  logic line_valid_r;
  logic [DEMAP_LAYER_W-1:0] line_layer_r;
  logic [LINE_PTR_W-1:0] line_addr_r;
  logic line_filled_r;
  logic line_live_r;
  logic line_frame_r;
  zk_frame_t line_frame_number_r;
  zk_epoch_t line_epoch_r;
  zk_rate_e line_rate_r;
  zk_llr_t [QPSK_BITS-1:0] line_bits_r;

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      line_valid_r <= 1'b0;
    end else if (issue_line || line_valid_r) begin
      line_valid_r <= issue_line;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_line) begin
      line_layer_r   <= layer_index;
      line_addr_r    <= line_pointer;
      line_filled_r  <= line_filled;
      line_frame_r   <= llr_tag_r.frame_start;
      line_frame_number_r <= llr_tag_r.frame;
      line_epoch_r   <= llr_tag_r.epoch;
      line_rate_r    <= (action == ACT_START) ? published_rate : ctx.rate;
      line_bits_r[0] <= llr_i;
      line_bits_r[1] <= llr_q;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_line) begin
      line_live_r <= !i_layer_restart[layer_index];
    end else if (line_valid_r && i_layer_restart[line_layer_r]) begin
      line_live_r <= 1'b0;
    end
  end

  // line rams, read at issue and written one clock later
  logic [LLR_W-1:0] line_rdata[DEMAP_LAYERS];

  for (genvar layer = 0; layer < DEMAP_LAYERS; layer++) begin : g_line
    logic read;
    logic write;
    logic [LINE_ADDR_W-1:0] addr;

    assign read  = issue_line && line_filled && (int'(layer_index) == layer);
    assign write = line_valid_r && line_live_r && (int'(line_layer_r) == layer);
    assign addr  = write ? LINE_ADDR_W'(line_addr_r) : LINE_ADDR_W'(line_pointer);

    zk_spram #(
        .DEPTH(LINE_DEPTH),
        .WIDTH(LLR_W)
    ) u_line (
        .i_clk  (i_clk),
        .i_ce   (run && (read || write)),
        .i_we   (write),
        .i_addr (addr),
        .i_wdata(unsigned'(line_bits_r[0])),
        .o_rdata(line_rdata[layer]),
        .i_sleep(1'b0)
    );

`ifndef SYNTHESIS
    a_port_once :
    assert property (@(posedge i_clk) disable iff (!dp_rst_n) !(read && write));
`endif
  end

  // deinterleaved bits
  logic out_valid_r;
  logic [DEMAP_LAYER_W-1:0] out_layer_r;
  logic out_frame_r;
  zk_frame_t out_frame_number_r;
  zk_epoch_t out_epoch_r;
  zk_rate_e out_rate_r;
  logic out_live_r;
  zk_llr_t [QPSK_BITS-1:0] out_bits_r;
  zk_llr_t line_old;

  always_comb begin
    line_old = '0;
    for (int index = 0; index < DEMAP_LAYERS; index++) begin
      if (int'(line_layer_r) == index) begin
        line_old = signed'(line_rdata[index]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (line_valid_r || out_valid_r) begin
      out_valid_r <= line_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (line_valid_r) begin
      out_layer_r <= line_layer_r;
      out_frame_r <= line_frame_r;
      out_frame_number_r <= line_frame_number_r;
      out_epoch_r <= line_epoch_r;
      out_rate_r  <= line_rate_r;
      if (line_filled_r) begin
        out_bits_r[0] <= line_old;
      end else begin
        out_bits_r[0] <= '0;
      end
      out_bits_r[1] <= line_bits_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (line_valid_r) begin
      out_live_r <= line_live_r && !i_layer_restart[line_layer_r];
    end else if (out_valid_r && i_layer_restart[out_layer_r]) begin
      out_live_r <= 1'b0;
    end
  end

  // depuncturing and output buffer
  zk_demap_punct u_punct (
      .i_clk        (i_clk),
      .i_rst_n      (dp_rst_n),
      .i_load       (out_valid_r),
      .i_layer      (out_layer_r),
      .i_rate       (out_rate_r),
      .i_frame_start(out_frame_r),
      .i_frame      (out_frame_number_r),
      .i_epoch      (out_epoch_r),
      .i_live       (out_live_r),
      .i_bits       (out_bits_r),
      .i_restart    (i_layer_restart),
      .o_bit_done   (bit_done),
      .o_count      (out_count),
      .o_llr_valid  (o_llr_valid),
      .i_llr_ready  (i_llr_ready),
      .o_llr_data   (o_llr_data),
      .o_llr_tag    (o_llr_tag)
  );

  // tables
  logic qam64_in_use;
  logic dqpsk_in_use;

  always_comb begin
    qam64_in_use = 1'b0;
    dqpsk_in_use = 1'b0;
    for (int index = 0; index < DEMAP_LAYERS; index++) begin
      if (ctx_r[index].running && ctx_r[index].modulation == MOD_64QAM) begin
        qam64_in_use = 1'b1;
      end
      if (ctx_r[index].running && ctx_r[index].modulation == MOD_DQPSK) begin
        dqpsk_in_use = 1'b1;
      end
    end
  end

  zk_demap_table u_table (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tbus_req    (i_tbus_req),
      .o_tbus_rsp    (o_tbus_rsp),
      .i_qam64_in_use(qam64_in_use),
      .i_dqpsk_in_use(dqpsk_in_use)
  );

`ifndef SYNTHESIS
  a_in_stable :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (i_cell_valid && !o_cell_ready) |=>
      (i_cell_valid && $stable(
      i_cell_data
  ) && $stable(
      i_cell_tag
  )));
  a_layer_known :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (llr_valid_r && llr_tag_r.layer != LAYER_NULL) |-> layer_ok);
  a_reserve_bound :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      int'(out_count) + int'(reserve_r) <= OUT_DEPTH);
  a_no_ports_in_reset :
  assert property (@(posedge i_clk) !run |-> (!o_cell_ready && !o_llr_valid));
`endif

endmodule
