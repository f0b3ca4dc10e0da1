module tdi_harness
  import zk_pkg::*;
(
    input logic i_clk,

    // free choices, held from the first cycle
    input logic [6:0] i_factor_0,
    input logic [6:0] i_factor_1,
    input logic [1:0] i_code,
    input logic       i_watch_carrier,

    // free in every cycle
    input logic     i_present,
    input zk_cell_t i_data,
    input logic     i_out_ready
);

  localparam int FACTOR_BITS = 7;
  localparam int REGION = 12;
  localparam int BANKS = 3;
  localparam int LANES = 4;
  localparam int CELL_BITS = $bits(zk_cell_t);
  localparam logic [3:0] LAST_SYMBOL = 4'd15;

  // The cell data never steers zk_tdi, and every bit of a cell takes the same path, so one
  // bit traces the cells. Only the watched cell has it set, and no other input cell or
  // unwritten store word does. The other bits are free and left out of the proof.
  localparam int TRACE = 0;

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
  logic [BANKS-1:0] bank_sleep;
  logic [31:0] access_count;

  zk_tdi #(
      .SEGMENTS      (2),
      .LAYERS        (2),
      .BANKS         (BANKS),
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
  logic [1:0] step = 2'd0;
  logic [1:0] loaded = 2'd0;
  logic request_r = 1'b0;
  logic streaming;

  assign rst_n = (step == 2'd3);
  assign streaming = (loaded == 2'd2);

  always_ff @(posedge i_clk) begin
    if (step != 2'd3) step <= step + 2'd1;
  end

  // held choices
  logic [FACTOR_BITS-1:0] factor_r[2];
  logic [1:0] code_r;
  logic watch_carrier_r;

  always_ff @(posedge i_clk) begin
    if (step == 2'd0) begin
      factor_r[0] <= i_factor_0;
      factor_r[1] <= i_factor_1;
      code_r <= i_code;
      watch_carrier_r <= i_watch_carrier;
    end
  end

  // expected delays, I = 2, 4 or 8 for codes 1 to 3 in mode 2 and no delay for code 0
  logic [11:0] delay[2];
  logic overflow;
  assign delay[0] = (code_r == 2'd0) ? 12'd0 : 12'(factor_r[0]) << code_r;
  assign delay[1] = (code_r == 2'd0) ? 12'd0 : 12'(factor_r[1]) << code_r;
  assign overflow = (int'(delay[0]) + int'(delay[1])) > REGION;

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

  // input cells, carriers 0 and 1 of each symbol, held until taken
  logic send_carrier = 1'b0;
  logic started = 1'b0;
  logic in_take;
  assign in_take = in_valid_r && in_ready;

  always_ff @(posedge i_clk) begin
    if (!streaming) begin
      in_valid_r <= 1'b0;
    end else if (!in_valid_r || in_ready) begin
      in_valid_r <= i_present;
      in_data_r  <= i_data;
    end
    if (in_take) begin
      send_carrier <= !send_carrier;
      started <= 1'b1;
    end
  end

  always_comb begin
    in_tag = '0;
    in_tag.symbol_start = !send_carrier;
    in_tag.frame_start = !started;
    in_tag.carrier = CARRIER_W'(2 + int'(send_carrier));
    in_tag.segment = 4'd1;
    in_tag.kind = KIND_DATA;
    in_tag.layer = LAYER_B;
    in_tag.epoch = 4'd1;
    in_tag.valid = 1'b1;
  end

  // Expected outputs are formed as cells are taken and queued in stream order, because every
  // input cell gives one output cell. A cell is valid from the symbol of its delay on, and the
  // trace bit comes out with the next cell of the watched carrier whose line pointer is the
  // watched cell's again, one delay later.
  localparam int QUEUE = 8;
  localparam int QUEUE_W = $clog2(QUEUE);

  logic [3:0] in_symbol = 4'd0;
  logic [3:0] pointer_r[2];
  logic [QUEUE-1:0] queue_valid_r;
  logic [QUEUE-1:0] queue_trace_r;
  logic [QUEUE_W:0] queue_count_r = '0;
  logic out_take;
  logic in_valid_expected;
  logic in_trace_expected;
  logic [3:0] pointer_next;
  logic [11:0] send_delay;
  assign out_take = out_valid && i_out_ready;
  assign send_delay = overflow ? 12'd0 : delay[send_carrier];
  assign in_valid_expected = !overflow && (12'(in_symbol) >= delay[send_carrier]);
  assign pointer_next = (12'(pointer_r[send_carrier]) + 12'd1 >= send_delay) ? 4'd0 :
      pointer_r[send_carrier] + 4'd1;

  always_ff @(posedge i_clk) begin
    if (!streaming) begin
      pointer_r[0] <= 4'd0;
      pointer_r[1] <= 4'd0;
    end else if (in_take) begin
      pointer_r[send_carrier] <= pointer_next;
      if (send_carrier && in_symbol != LAST_SYMBOL) in_symbol <= in_symbol + 4'd1;
    end
  end

  // the queue shifts towards entry 0 at each output
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < QUEUE; entry++) begin
      if (out_take && entry < QUEUE - 1) begin
        queue_valid_r[entry] <= queue_valid_r[entry+1];
        queue_trace_r[entry] <= queue_trace_r[entry+1];
      end
      if (in_take && int'(queue_count_r) - int'(out_take) == entry) begin
        queue_valid_r[entry] <= in_valid_expected;
        queue_trace_r[entry] <= in_trace_expected;
      end
    end
    if (in_take != out_take) queue_count_r <= in_take ? queue_count_r + 1'b1 : queue_count_r - 1'b1;
  end

  // the watched cell: any one cell of the watched carrier, at a time the solver picks
  typedef enum logic [1:0] {
    WATCH_IDLE,
    WATCH_DUE,
    WATCH_DONE
  } watch_state_e;

  watch_state_e watch_state = WATCH_IDLE;
  logic [3:0] watch_pointer_r;
  logic watch_send;
  logic watch_read;
  logic watch_out;

  assign watch_send = in_take && in_data_r[TRACE];
  assign watch_out  = out_take && queue_trace_r[0];

`ifdef TDI_FORMAL_LATE
  // deliberately one symbol late, so this build must fail
  logic late_r = 1'b0;
  assign watch_read = in_take && (watch_state == WATCH_DUE) && (send_carrier == watch_carrier_r) &&
      (pointer_r[send_carrier] == watch_pointer_r) && late_r;
  always_ff @(posedge i_clk) begin
    if (in_take && watch_state == WATCH_DUE && send_carrier == watch_carrier_r &&
        pointer_r[send_carrier] == watch_pointer_r)
      late_r <= 1'b1;
  end
`else
  assign watch_read = in_take && (watch_state == WATCH_DUE) && (send_carrier == watch_carrier_r) &&
      (pointer_r[send_carrier] == watch_pointer_r);
`endif
  assign in_trace_expected = watch_read || (watch_send && send_delay == '0);

  always_comb begin
    if (streaming && in_valid_r && in_data_r[TRACE]) begin
      assume (watch_state == WATCH_IDLE && send_carrier == watch_carrier_r);
    end
  end

  always_ff @(posedge i_clk) begin
    case (watch_state)
      WATCH_IDLE: begin
        if (watch_send) begin
          watch_state <= (send_delay == '0) ? WATCH_DONE : WATCH_DUE;
          watch_pointer_r <= pointer_r[send_carrier];
        end
      end
      WATCH_DUE: begin
        if (watch_read) watch_state <= WATCH_DONE;
      end
      default: ;
    endcase
  end

  // The store model keeps the watched cell at its place by the address rule: segment 1's
  // region, the line start after the lines of the lower carriers, and the line pointer.
  // Every other cell read has its trace bit clear.
  logic [11:0] watch_address;
  logic [1:0] watch_bank;
  logic watch_word;
  logic [1:0] watch_lane;
  logic watching;
  assign watch_address = 12'(REGION) + (watch_carrier_r ? delay[0] : 12'd0) + 12'(watch_pointer_r);
  assign watch_bank = watch_address[4:3];
  assign watch_word = watch_address[2];
  assign watch_lane = watch_address[1:0];
  assign watching = (watch_state != WATCH_IDLE);

  logic holds_r = 1'b0;
  logic [BANKS-1:0] read_watched_r = '0;
  logic [BANKS-1:0][LANES-1:0] trace_written;
  logic [BANKS-1:0] watched_write;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_store
    logic access;
    logic write;
    logic read;
    logic here;
    assign access = u_dut.g_bank[bank].u_cells.i_ce && !u_dut.g_bank[bank].u_cells.i_sleep;
    assign write = access && u_dut.g_bank[bank].u_cells.i_we;
    assign read = access && !u_dut.g_bank[bank].u_cells.i_we;
    assign here = watching && (int'(watch_bank) == bank) &&
        (u_dut.g_bank[bank].u_cells.i_addr == watch_word);
    assign watched_write[bank] = write && here;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign trace_written[bank][lane] = write &&
          u_dut.g_bank[bank].u_cells.i_wdata[lane*CELL_BITS+TRACE];

      // the watched lane of a word read from the watched place has the trace bit exactly when
      // the store model holds it, and every other lane has it clear
      always_comb begin
        assume (u_dut.g_bank[bank].u_cells.o_rdata[lane*CELL_BITS+TRACE] ==
                (read_watched_r[bank] && int'(watch_lane) == lane));
      end
    end

    // read data stays until the bank's next read
    always_ff @(posedge i_clk) begin
      if (rst_n && read) read_watched_r[bank] <= here && holds_r;
    end
  end

  // a store of the trace bit anywhere else is a wrong address or a copy
  logic trace_elsewhere;
  always_comb begin
    trace_elsewhere = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (trace_written[bank][lane] && !(watched_write[bank] && int'(watch_lane) == lane)) begin
          trace_elsewhere = 1'b1;
        end
      end
    end
  end

  // the watched bank is picked by compare, because an index past the last bank is a free value
  logic watched_asleep;
  logic watched_stored;
  always_comb begin
    watched_asleep = 1'b0;
    watched_stored = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (int'(watch_bank) == bank && bank_sleep[bank]) watched_asleep = 1'b1;
      if (watched_write[bank] && trace_written[bank][watch_lane]) watched_stored = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      if (watched_asleep) begin
        holds_r <= 1'b0;
      end else if (watched_write != '0) begin
        holds_r <= watched_stored;
      end
    end
  end

`ifdef TDI_FORMAL_STEADY
  // neither side stalls
  always_comb begin
    assume (i_present);
    assume (i_out_ready);
  end
`endif

`ifdef TDI_FORMAL_REACH
  // must fail: the watched cell leaves at the largest delay, and at a delay of 2 or more with the
  // input idle and the output stalled while it waits in its line
  logic gap_seen_r = 1'b0;
  logic stall_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (watch_state == WATCH_DUE) begin
      if (!in_valid_r) gap_seen_r <= 1'b1;
      if (out_valid && !i_out_ready) stall_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
`ifdef TDI_FORMAL_STALL
      assert (!(watch_out && !overflow && delay[watch_carrier_r] >= 12'd2 && gap_seen_r &&
                stall_seen_r));
`else
      assert (!(watch_out && !overflow && delay[watch_carrier_r] == 12'(REGION)));
`endif
    end
  end
`else
  // valid exactly from the delay on, no access to a sleeping bank, nothing out before the stream
  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      if (out_take) assert (out_tag.valid == queue_valid_r[0]);
      assert (int'(queue_count_r) < QUEUE);
      assert ((bank_sleep & {u_dut.g_bank[2].u_cells.i_ce, u_dut.g_bank[1].u_cells.i_ce,
                             u_dut.g_bank[0].u_cells.i_ce}) == '0);
    end
  end

  a_no_early_output :
  assert property (@(posedge i_clk) !rst_n || !out_valid || streaming);

  // the trace bit out once, exactly its delay later, and stored at one place only
  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      if (out_take) assert (out_data[TRACE] == queue_trace_r[0]);
      assert (!trace_elsewhere);
    end
  end
`endif

endmodule
