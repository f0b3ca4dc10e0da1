module tdi_harness
  import zk_pkg::*;
(
    input logic i_clk,

    // free choices, held from the first cycle where marked
    input logic     [6:0] i_factor_0,
    input logic     [6:0] i_factor_1,
    input logic     [1:0] i_code,
    input logic           i_watch_carrier,
    input logic     [1:0] i_watch_symbol,
    input zk_cell_t       i_marker,
    input logic           i_present,
    input zk_cell_t       i_data,
    input logic           i_out_ready
);

  localparam int FACTOR_BITS = 7;
  localparam int REGION = 12;
  localparam int SYMBOL_W = 4;

  // without stalls the proof reaches further, so it takes longer delays and overflowing regions
`ifdef TDI_FORMAL_STEADY
  localparam logic [11:0] MAX_DELAY = 12'd8;
  localparam logic [1:0] LAST_WATCH = 2'd3;
  localparam logic [1:0] LAST_CODE = 2'd3;
`else
  localparam logic [11:0] MAX_DELAY = 12'd4;
  localparam logic [1:0] LAST_WATCH = 2'd1;
  localparam logic [1:0] LAST_CODE = 2'd2;
`endif

  // reduced store: two segments of two carriers in mode 2, regions of 12 cells in banks of 8, so
  // the watched segment 1 spans banks 1 and 2; segment 0 belongs to an inactive layer and is not sent
  logic rst_n;
  logic in_valid_r;
  logic in_ready;
  zk_cell_t in_data_r;
  zk_tag_t in_tag;
  logic out_valid;
  zk_cell_t out_data;
  zk_btag_t out_tag;
  zk_param_set_t sets[2];
  zk_tbus_req_t tbus_req;
  zk_tbus_rsp_t tbus_rsp;
  logic [1:0] segment_error;
  logic [2:0] bank_sleep;
  logic [31:0] access_count;

  zk_tdi #(
      .SEGMENTS      (2),
      .LAYERS        (2),
      .BANKS         (3),
      .BANK_CELLS    (8),
      .REGION        (REGION),
      .CARRIERS_MODE1(1),
      .STRIDE        (4)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_dp_rst_n     (rst_n),
      .i_test_mode    (1'b0),
      .i_in_valid     (in_valid_r),
      .o_in_ready     (in_ready),
      .i_in_data      (in_data_r),
      .i_in_tag       (in_tag),
      .o_out_valid    (out_valid),
      .i_out_ready    (i_out_ready),
      .o_out_data     (out_data),
      .o_out_tag      (out_tag),
      .i_mode         (MODE_2),
      .i_param_sets   (sets),
      .i_layer_restart(3'b000),
      .i_tbus_req     (tbus_req),
      .o_tbus_rsp     (tbus_rsp),
      .o_segment_error(segment_error),
      .o_bank_sleep   (bank_sleep),
      .o_access_count (access_count)
  );

  // reset, table load, then the stream
  logic [7:0] step = 8'd0;
  logic [1:0] loaded = 2'd0;
  logic request_r = 1'b0;
  logic streaming;

  assign rst_n = (step >= 8'd2);
  assign streaming = (loaded == 2'd2);

  always_ff @(posedge i_clk) begin
    if (step != 8'hff) step <= step + 8'd1;
  end

  // held choices
  logic [FACTOR_BITS-1:0] factor_r[2];
  logic [1:0] code_r;
  logic watch_carrier_r;
  logic [1:0] watch_symbol_r;
  zk_cell_t marker_r;

  always_ff @(posedge i_clk) begin
    if (step == 8'd0) begin
      factor_r[0] <= i_factor_0;
      factor_r[1] <= i_factor_1;
      code_r <= i_code;
      watch_carrier_r <= i_watch_carrier;
      watch_symbol_r <= i_watch_symbol;
      marker_r <= i_marker;
    end
  end

  // expected delays
  // I = 2, 4 or 8 for codes 1 to 3 in mode 2
  logic [11:0] delay[2];
  logic overflow;
  assign delay[0] = 12'(factor_r[0]) << code_r;
  assign delay[1] = 12'(factor_r[1]) << code_r;
  assign overflow = (int'(delay[0]) + int'(delay[1])) > REGION;

  always_comb begin
    if (step != 8'd0) begin
      assume (code_r != 2'd0 && code_r <= LAST_CODE);
      assume (delay[0] <= MAX_DELAY);
      assume (delay[1] <= MAX_DELAY);
      assume (watch_symbol_r <= LAST_WATCH);
    end
  end

`ifdef TDI_FORMAL_STEADY
  // neither side stalls
  always_comb begin
    assume (i_present);
    assume (i_out_ready);
  end
`endif

  // table writes of both factors of mode 2
  always_ff @(posedge i_clk) begin
    if (rst_n && !streaming) begin
      if (tbus_rsp.ack) begin
        request_r <= 1'b0;
        loaded <= loaded + 2'd1;
      end else if (!request_r) begin
        request_r <= 1'b1;
      end
    end
  end

  always_comb begin
    tbus_req = '0;
    tbus_req.valid = request_r;
    tbus_req.write = 1'b1;
    tbus_req.table_id = TABLE_TDI_DELAY;
    tbus_req.index = 16'(4 + int'(loaded[0]));
    tbus_req.wdata = 32'(factor_r[loaded[0]]);
  end

  always_comb begin
    sets[0] = '0;
    sets[0].layer[0].modulation = MOD_NONE;
    sets[0].layer[0].rate = RATE_1_2;
    sets[0].layer[0].segments = 4'd1;
    sets[0].layer[1].modulation = MOD_QPSK;
    sets[0].layer[1].rate = RATE_1_2;
    sets[0].layer[1].interleave = code_r;
    sets[0].layer[1].segments = 4'd1;
    sets[0].layer[2].modulation = MOD_NONE;
    sets[1] = sets[0];
  end

  // input cells, carrier 0 and 1 of each symbol, held until taken
  logic [SYMBOL_W-1:0] send_symbol = '0;
  logic send_carrier = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!streaming) begin
      in_valid_r <= 1'b0;
    end else if (!in_valid_r || in_ready) begin
      in_valid_r <= i_present;
      in_data_r  <= i_data;
    end
    if (in_valid_r && in_ready) begin
      send_carrier <= !send_carrier;
      if (send_carrier && send_symbol != '1) send_symbol <= send_symbol + 1'b1;
    end
  end

  always_comb begin
    in_tag = '0;
    in_tag.symbol_start = !send_carrier;
    in_tag.frame_start = (send_symbol == '0) && !send_carrier;
    in_tag.carrier = CARRIER_W'(2 + int'(send_carrier));
    in_tag.segment = 4'd1;
    in_tag.kind = KIND_DATA;
    in_tag.layer = LAYER_B;
    in_tag.epoch = 4'd1;
    in_tag.valid = 1'b1;
  end

  // only the watched cell carries the marker
  logic send_watched;
  assign send_watched = (send_symbol == SYMBOL_W'(watch_symbol_r)) &&
      (send_carrier == watch_carrier_r);

  always_comb begin
    if (streaming && in_valid_r) begin
      assume ((in_data_r == marker_r) == send_watched);
    end
  end

  // output cells in input order
  logic [SYMBOL_W-1:0] out_symbol = '0;
  logic out_carrier = 1'b0;
  logic out_take;
  logic expect_valid;
  logic out_is_watch_time;
  assign out_take = out_valid && i_out_ready;
  assign expect_valid = !overflow && (int'(out_symbol) >= int'(delay[out_carrier]));
`ifdef TDI_FORMAL_SANITY
  // deliberately one symbol late, so this build must fail
  assign out_is_watch_time = (out_carrier == watch_carrier_r) &&
      (int'(out_symbol) == int'(watch_symbol_r) + int'(delay[watch_carrier_r]) + 1);
`else
  assign out_is_watch_time = (out_carrier == watch_carrier_r) &&
      (int'(out_symbol) == int'(watch_symbol_r) + int'(delay[watch_carrier_r]));
`endif

  always_ff @(posedge i_clk) begin
    if (out_take) begin
      out_carrier <= !out_carrier;
      if (out_carrier && out_symbol != '1) out_symbol <= out_symbol + 1'b1;
    end
  end

  // valid exactly from the delay on, the marked cell out once and exactly its delay later
  always_ff @(posedge i_clk) begin
    if (rst_n && out_take && out_symbol != '1) begin
      assert (out_tag.valid == expect_valid);
      if (out_tag.valid && out_data == marker_r) assert (out_is_watch_time);
      if (out_is_watch_time && expect_valid) assert (out_data == marker_r);
    end
  end

`ifdef TDI_FORMAL_REACH
  // the latest watched output must be reachable within the depth, so this build must fail
  always_comb begin
    if (step != 8'd0) begin
      assume (watch_symbol_r == LAST_WATCH);
      assume (watch_carrier_r == 1'b1);
      assume (delay[1] == MAX_DELAY);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) assert (!(out_take && out_is_watch_time));
  end
`endif

  // nothing leaves before the stream starts
  a_no_early_output :
  assert property (@(posedge i_clk) !rst_n || !out_valid || streaming);

endmodule
