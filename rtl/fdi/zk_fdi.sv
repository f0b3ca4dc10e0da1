module zk_fdi
  import zk_pkg::*;
  import zk_fdi_pkg::*;
#(
    parameter  int SEGMENTS = zk_build_pkg::SEGMENTS,
    localparam int DEPTH    = SEGMENTS * SEG_CELLS_MAX,
    localparam int ADDR_W   = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,
    input logic i_test_mode,

    // cells from zk_chest
    input  logic     i_in_valid,
    output logic     o_in_ready,
    input  zk_cell_t i_in_data,
    input  zk_tag_t  i_in_tag,

    // cells to zk_tdi
    output logic     o_out_valid,
    input  logic     i_out_ready,
    output zk_cell_t o_out_data,
    output zk_tag_t  o_out_tag,

    output logic [MER_VALUE_W-1:0] o_mer[LAYERS_MAX],

    // configuration
    input zk_mode_e      i_mode,
    input zk_param_set_t i_param_sets[2],

    // table bus
    input  zk_tbus_req_t i_tbus_req,
    output zk_tbus_rsp_t o_tbus_rsp
);

  localparam int FIFO_W = $clog2(OUT_FIFO_DEPTH);
  localparam int CREDIT_W = $clog2(OUT_FIFO_DEPTH + 1);

  // datapath reset covers both domains
  logic dp_rst_n;
  assign dp_rst_n = i_rst_n && i_dp_rst_n;

  logic clk;

  // input register
  logic in_valid_r;
  zk_cell_t in_data_r;
  zk_fdi_in_tag_t in_tag_r;
  logic in_take;

  assign o_in_ready = dp_rst_n && (!in_valid_r || in_take);

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      in_valid_r <= 1'b0;
    end else if (o_in_ready && (i_in_valid || in_valid_r)) begin
      in_valid_r <= i_in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (i_in_valid && o_in_ready) begin
      in_data_r <= i_in_data;
      in_tag_r <= '{
          symbol_start: i_in_tag.symbol_start,
          frame_start: i_in_tag.frame_start,
          frame: i_in_tag.frame,
          symbol: i_in_tag.symbol,
          carrier: i_in_tag.carrier,
          segment: i_in_tag.segment,
          epoch: i_in_tag.epoch,
          impulse: i_in_tag.impulse,
          valid: i_in_tag.valid
      };
    end
  end

  // half states, the write half fills while the read half drains
  logic write_half_r;
  logic read_half_r;
  logic [1:0] full_r;
  logic open_r;
  logic loaded_r;
  zk_fdi_config_t config_r;
  zk_epoch_t config_epoch_r;
  zk_fdi_meta_t fill_meta_r;
  logic [SEGMENTS-1:0] fill_received_r;
  zk_fdi_config_t half_config_r[2];
  zk_fdi_meta_t half_meta_r[2];
  logic [SEGMENTS-1:0] half_received_r[2];
  logic read_done;

  logic close_early;
  logic write;
  logic opening;
  logic load;
  logic close;
  zk_fdi_config_t config_next;
  zk_fdi_meta_t meta_next;
  logic [SEGMENTS-1:0] received_next;
  logic [SEGMENTS-1:0] segment_bit;
  logic [CARRIER_W-1:0] last_carrier;

  // unit clock, while a cell waits at the input, a half is full or read out, the
  // output buffer holds cells or a table-bus request is served
  logic activity;
  logic order_busy;
  logic scale_valid_r;
  logic mer_busy;

  assign activity = i_in_valid || in_valid_r || (|full_r) || order_busy || scale_valid_r
      || mer_busy || o_out_valid || i_tbus_req.valid || o_tbus_rsp.ack;

  zk_idle_cg u_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(dp_rst_n),
      .i_test_mode(i_test_mode),
      .i_activity(activity),
      .o_clk     (clk)
  );

  // a symbol_start meeting an open half closes it and waits one cycle
  assign close_early = dp_rst_n && in_valid_r && open_r && in_tag_r.symbol_start;
  assign in_take = dp_rst_n && in_valid_r && !close_early &&
      (!full_r[write_half_r] || (!open_r && !in_tag_r.symbol_start));
  assign write = in_take && (open_r || in_tag_r.symbol_start);
  assign opening = in_take && !open_r && in_tag_r.symbol_start;

  assign load = opening && (!loaded_r || (in_tag_r.frame_start &&
      (in_tag_r.epoch != config_epoch_r || i_mode != config_r.mode)));

  always_comb begin
    config_next = config_r;
    if (load) begin
      config_next.mode = i_mode;
      config_next.set  = i_param_sets[in_tag_r.epoch[0]];
    end
  end

  assign last_carrier = (CARRIER_W'(unsigned'(SEGMENTS * SEG_DATA_CARRIERS_MODE1)) <<
      config_next.mode) - 1'b1;
  assign close = close_early || (write && in_tag_r.carrier == last_carrier);

  always_comb begin
    segment_bit = '0;
    for (int segment = 0; segment < SEGMENTS; segment++) begin
      if (in_tag_r.segment == SEGMENT_W'(unsigned'(segment))) begin
        segment_bit[segment] = 1'b1;
      end
    end
  end

  always_comb begin
    if (opening) begin
      meta_next = '{
          symbol: in_tag_r.symbol,
          frame_start: in_tag_r.frame_start,
          frame: in_tag_r.frame,
          epoch: in_tag_r.epoch,
          impulse: in_tag_r.impulse,
          valid: in_tag_r.valid
      };
      received_next = segment_bit;
    end else begin
      meta_next = fill_meta_r;
      received_next = fill_received_r;
      if (write) begin
        meta_next.impulse = fill_meta_r.impulse || in_tag_r.impulse;
        meta_next.valid = fill_meta_r.valid && in_tag_r.valid;
        received_next = fill_received_r | segment_bit;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      write_half_r <= 1'b0;
      read_half_r  <= 1'b0;
      full_r       <= '0;
      open_r       <= 1'b0;
      loaded_r     <= 1'b0;
    end else if (write || close || read_done) begin
      if (close) begin
        write_half_r <= !write_half_r;
      end
      if (read_done) begin
        read_half_r <= !read_half_r;
      end
      for (int half = 0; half < 2; half++) begin
        if (close && write_half_r == half[0]) begin
          full_r[half] <= 1'b1;
        end else if (read_done && read_half_r == half[0]) begin
          full_r[half] <= 1'b0;
        end
      end
      if (close) begin
        open_r <= 1'b0;
      end else if (write) begin
        open_r <= 1'b1;
      end
      if (load) begin
        loaded_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      config_r       <= config_next;
      config_epoch_r <= in_tag_r.epoch;
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      fill_meta_r     <= meta_next;
      fill_received_r <= received_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      if (close && write_half_r == half[0]) begin
        half_config_r[half]   <= config_next;
        half_meta_r[half]     <= meta_next;
        half_received_r[half] <= received_next;
      end
    end
  end

  // modes whose table entries are read now or later
  logic [2:0] in_use;
  always_comb begin
    in_use = '0;
    for (int mode = 0; mode < 3; mode++) begin
      if (loaded_r && config_r.mode == zk_mode_e'(mode)) begin
        in_use[mode] = 1'b1;
      end
      for (int half = 0; half < 2; half++) begin
        if (full_r[half] && half_config_r[half].mode == zk_mode_e'(mode)) begin
          in_use[mode] = 1'b1;
        end
      end
    end
  end

  // readout
  logic issue;
  logic credit;
  logic table_read;
  logic [RAND_ADDR_W-1:0] table_addr;
  zk_fdi_pos_t table_position;
  logic ram_read;
  logic [ADDR_W-1:0] ram_addr;
  logic cell_valid;
  logic cell_source_ok;
  zk_tag_t cell_tag;
  zk_fdi_class_t cell_class;

  zk_fdi_order #(
      .SEGMENTS(SEGMENTS)
  ) u_order (
      .i_clk           (clk),
      .i_dp_rst_n      (dp_rst_n),
      .i_pending       (full_r[read_half_r]),
      .i_config        (half_config_r[read_half_r]),
      .i_meta          (half_meta_r[read_half_r]),
      .i_received      (half_received_r[read_half_r]),
      .o_done          (read_done),
      .i_credit        (credit),
      .o_issue         (issue),
      .o_table_read    (table_read),
      .o_table_addr    (table_addr),
      .i_table_position(table_position),
      .o_ram_read      (ram_read),
      .o_ram_addr      (ram_addr),
      .o_cell_valid    (cell_valid),
      .o_cell_source_ok(cell_source_ok),
      .o_cell_tag      (cell_tag),
      .o_cell_class    (cell_class),
      .o_busy          (order_busy)
  );

  zk_fdi_table u_table (
      .i_clk        (clk),
      .i_rst_n      (i_rst_n),
      .i_test_mode  (i_test_mode),
      .i_tbus_req   (i_tbus_req),
      .o_tbus_rsp   (o_tbus_rsp),
      .i_dp_read    (table_read),
      .i_dp_addr    (table_addr),
      .o_dp_position(table_position),
      .i_in_use     (in_use)
  );

  // ping-pong symbol RAM
  zk_cell_t half_rdata[2];
  logic rdata_half_r;

  for (genvar half = 0; half < 2; half++) begin : g_half
    logic half_write;
    logic half_read;
    assign half_write = write && (write_half_r == half[0]);
    assign half_read  = ram_read && (read_half_r == half[0]);

    zk_spram #(
        .DEPTH(DEPTH),
        .WIDTH($bits(zk_cell_t))
    ) u_ram (
        .i_clk  (clk),
        .i_test_mode(i_test_mode),
        .i_ce   (half_write || half_read),
        .i_we   (half_write),
        .i_addr (half_write ? ADDR_W'(in_tag_r.carrier) : ram_addr),
        .i_wdata(in_data_r),
        .o_rdata(half_rdata[half]),
        .i_sleep(1'b0)
    );
  end

  always_ff @(posedge clk) begin
    if (ram_read) begin
      rdata_half_r <= read_half_r;
    end
  end

  // scale stage, the ram output is registered before the multiply
  localparam int PRODUCT_W = CELL_IQ_W + SCALE_W + 1;

  zk_cell_t scale_cell_r;
  zk_tag_t scale_tag_r;
  zk_fdi_class_t scale_class_r;
  zk_cell_t scaled_cell;
  logic signed [MER_IQ_W-1:0] fine_i;
  logic signed [MER_IQ_W-1:0] fine_q;

  function automatic logic signed [PRODUCT_W-1:0] scale_product(
      input logic signed [CELL_IQ_W-1:0] value, input logic [SCALE_W-1:0] factor);
    return PRODUCT_W'(value) * PRODUCT_W'($signed({1'b0, factor}));
  endfunction

  // the cell rounded to its grid, and with MER_FRAC_W more bits for the mer
  function automatic logic signed [CELL_IQ_W-1:0] coarse(
      input logic signed [PRODUCT_W-1:0] product);
    return CELL_IQ_W'((product + $signed(PRODUCT_W'(1 << (SCALE_SHIFT - 1)))) >>> SCALE_SHIFT);
  endfunction

  function automatic logic signed [MER_IQ_W-1:0] fine(input logic signed [PRODUCT_W-1:0] product);
    localparam int FINE_SHIFT = SCALE_SHIFT - MER_FRAC_W;
    return MER_IQ_W'((product + $signed(PRODUCT_W'(1 << (FINE_SHIFT - 1)))) >>> FINE_SHIFT);
  endfunction

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      scale_valid_r <= 1'b0;
    end else begin
      scale_valid_r <= cell_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cell_valid) begin
      scale_cell_r  <= cell_source_ok ? half_rdata[rdata_half_r] : '0;
      scale_tag_r   <= cell_tag;
      scale_class_r <= cell_class;
    end
  end

  logic [SCALE_W-1:0] scale_factor;
  logic signed [PRODUCT_W-1:0] product_i;
  logic signed [PRODUCT_W-1:0] product_q;

  assign scale_factor = (scale_class_r.modulation == MOD_QPSK) ? SCALE_QPSK : SCALE_16QAM;
  assign product_i = scale_product(scale_cell_r.i, scale_factor);
  assign product_q = scale_product(scale_cell_r.q, scale_factor);

  always_comb begin
    scaled_cell = scale_cell_r;
    fine_i = MER_IQ_W'(scale_cell_r.i) <<< MER_FRAC_W;
    fine_q = MER_IQ_W'(scale_cell_r.q) <<< MER_FRAC_W;
    if (scale_class_r.rescale) begin
      scaled_cell.i = coarse(product_i);
      scaled_cell.q = coarse(product_q);
      fine_i = fine(product_i);
      fine_q = fine(product_q);
    end
  end

  // mer of every coherent layer against its own grid
  logic mer_take;
  assign mer_take = scale_valid_r && scale_tag_r.valid && scale_cell_r.csi != '0 &&
      (scale_class_r.modulation == MOD_QPSK || scale_class_r.modulation == MOD_16QAM ||
       scale_class_r.modulation == MOD_64QAM);

  zk_fdi_mer u_mer (
      .i_clk       (clk),
      .i_rst_n     (dp_rst_n),
      .i_valid     (mer_take),
      .i_cell_i    (fine_i),
      .i_cell_q    (fine_q),
      .i_modulation(scale_class_r.modulation),
      .i_layer     (scale_tag_r.layer),
      .o_mer       (o_mer),
      .o_busy      (mer_busy)
  );

  // output buffer, credits count cells in flight and buffered
  zk_cell_t fifo_cell_r[OUT_FIFO_DEPTH];
  zk_tag_t fifo_tag_r[OUT_FIFO_DEPTH];
  logic [FIFO_W-1:0] fifo_write_r;
  logic [FIFO_W-1:0] fifo_read_r;
  logic [CREDIT_W-1:0] credit_used_r;
  logic [CREDIT_W-1:0] fifo_count_r;
  logic out_pop;

  assign out_pop = o_out_valid && i_out_ready;
  assign credit  = (int'(credit_used_r) < OUT_FIFO_DEPTH);

  always_ff @(posedge clk) begin
    if (scale_valid_r) begin
      fifo_cell_r[fifo_write_r] <= scaled_cell;
      fifo_tag_r[fifo_write_r]  <= scale_tag_r;
    end
  end

  function automatic logic [FIFO_W-1:0] fifo_step(input logic [FIFO_W-1:0] pointer);
    return (int'(pointer) == OUT_FIFO_DEPTH - 1) ? '0 : pointer + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      fifo_write_r  <= '0;
      fifo_read_r   <= '0;
      fifo_count_r  <= '0;
      credit_used_r <= '0;
    end else if (scale_valid_r || out_pop || issue) begin
      if (scale_valid_r) begin
        fifo_write_r <= fifo_step(fifo_write_r);
      end
      if (out_pop) begin
        fifo_read_r <= fifo_step(fifo_read_r);
      end
      if (scale_valid_r != out_pop) begin
        fifo_count_r <= scale_valid_r ? fifo_count_r + 1'b1 : fifo_count_r - 1'b1;
      end
      if (issue != out_pop) begin
        credit_used_r <= issue ? credit_used_r + 1'b1 : credit_used_r - 1'b1;
      end
    end
  end

  assign o_out_valid = dp_rst_n && (fifo_count_r != '0);
  assign o_out_data  = fifo_cell_r[fifo_read_r];
  assign o_out_tag   = fifo_tag_r[fifo_read_r];

`ifndef SYNTHESIS
  a_in_hold :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (i_in_valid && !o_in_ready) |=> (i_in_valid && $stable(
      i_in_data
  ) && $stable(
      i_in_tag
  )));
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (o_out_valid && !i_out_ready) |=> (o_out_valid && $stable(
      o_out_data
  ) && $stable(
      o_out_tag
  )));
  a_carrier_range :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      write |-> (in_tag_r.carrier <= last_carrier));
  a_segment_range :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      write |-> (int'(in_tag_r.segment) < SEGMENTS));
  a_halves_apart :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (write && ram_read) |-> (write_half_r != read_half_r));
  a_write_half_free :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) write |-> !full_r[write_half_r]);
  a_read_half_full :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) ram_read |-> full_r[read_half_r]);
  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      scale_valid_r |-> (int'(fifo_count_r) < OUT_FIFO_DEPTH));
  a_rescale_coherent :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (scale_valid_r && scale_class_r.rescale) |->
      (scale_class_r.modulation == MOD_QPSK || scale_class_r.modulation == MOD_16QAM));
  a_credit_covers_fifo :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) fifo_count_r <= credit_used_r);
`endif

endmodule
