module zk_tdi
  import zk_pkg::*;
  import zk_tdi_pkg::*;
#(
    parameter  int SEGMENTS       = zk_build_pkg::SEGMENTS,
    parameter  int LAYERS         = zk_build_pkg::LAYERS,
    parameter  int BANKS          = zk_build_pkg::TDI_BANKS,
    parameter  int BANK_CELLS     = zk_build_pkg::TDI_BANK_CELLS,
    parameter  int REGION         = REGION_CELLS,
    parameter  int CARRIERS_MODE1 = SEG_DATA_CARRIERS_MODE1,
    parameter  int STRIDE         = TABLE_STRIDE,
    localparam int ADDR_W         = $clog2(BANKS * BANK_CELLS),
    localparam int BANK_W         = (BANKS > 1) ? $clog2(BANKS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,
    input logic i_test_mode,

    // cells from zk_fdi
    input  logic     i_in_valid,
    output logic     o_in_ready,
    input  zk_cell_t i_in_data,
    input  zk_tag_t  i_in_tag,

    // cells to zk_demap
    output logic     o_out_valid,
    input  logic     i_out_ready,
    output zk_cell_t o_out_data,
    output zk_btag_t o_out_tag,

    // configuration
    input zk_mode_e                       i_mode,
    input zk_param_set_t                  i_param_sets   [2],
    input logic          [LAYERS_MAX-1:0] i_layer_restart,

    // table bus
    input  zk_tbus_req_t i_tbus_req,
    output zk_tbus_rsp_t o_tbus_rsp,

    // status
    output logic [SEGMENTS-1:0] o_segment_error,
    output logic [   BANKS-1:0] o_bank_sleep,
    output logic [        31:0] o_access_count
);

  localparam int J_W = $clog2(STRIDE);
  localparam int SEG_W = (SEGMENTS > 1) ? $clog2(SEGMENTS) : 1;
  localparam int OFFSET_W = ADDR_W;
  localparam int POINTER_DEPTH = SEGMENTS * CARRIERS_MODE1 * 4;
  localparam int POINTER_ADDR_W = $clog2(POINTER_DEPTH);
  localparam int WORDS = BANK_CELLS / CELLS_PER_WORD;
  localparam int WORD_ADDR_W = $clog2(WORDS);
  localparam int WORD_W = CELL_W * CELLS_PER_WORD;
  localparam int KSUM_W = $clog2(4 * CARRIERS_MODE1 * ((1 << FACTOR_W) - 1) + 1);
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_W = $clog2(FIFO_DEPTH);
  localparam int ISSUE_GAP = 4;
  localparam int STAGES = 9;

  // datapath reset covers both domains
  logic dp_rst_n;
  assign dp_rst_n = i_rst_n && i_dp_rst_n;

  // constant segment geometry
  logic [ADDR_W-1:0] seg_start[SEGMENTS];
  logic [CARRIER_W-1:0] seg_first_carrier[SEGMENTS];
  for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_geometry
    assign seg_start[segment] = ADDR_W'(segment * REGION);
    assign seg_first_carrier[segment] = CARRIER_W'(segment * CARRIERS_MODE1);
  end

  // configuration
  logic config_load;
  logic config_busy;
  logic configured;
  zk_mode_e mode;
  zk_epoch_t epoch;
  logic [SEGMENTS-1:0] seg_active;
  zk_layer_e seg_layer[SEGMENTS];
  logic [ICODE_W-1:0] seg_icode[SEGMENTS];
  logic [SEGMENTS-1:0] seg_error;
  logic [SEGMENTS-1:0] config_restart;
  logic [BANKS-1:0] bank_sleep;
  logic [KSUM_W-1:0] factor_sum[TABLE_MODES];

  // table
  logic table_ready;
  logic table_access;
  logic [FACTOR_W-1:0] table_factor;

  // input register
  logic in_valid_r;
  logic in_indexed_r;
  zk_cell_t in_data_r;
  zk_carrier_t in_cell_index_r;
  zk_segment_t in_segment_r;
  zk_layer_e in_layer_r;
  logic in_frame_start_r;
  zk_frame_t in_frame_r;
  zk_epoch_t in_epoch_r;
  logic in_cell_ok_r;
  logic [J_W-1:0] in_carrier_r;
  logic [SEG_W-1:0] in_segment;
  logic [CARRIER_W-1:0] in_seg_base;
  logic [J_W-1:0] in_offset;

  // issue
  logic [2:0] gap_r;
  logic [2:0] credits_r;
  logic pipe_empty;
  logic need_load;
  logic issue;
  logic out_pop;

  // segment state
  logic [SEGMENTS-1:0] seg_pending_r;
  logic [AGE_W-1:0] seg_age_r[SEGMENTS];
  logic issue_first;
  logic issue_pending;
  logic [AGE_W-1:0] issue_age;
  logic [AGE_W-1:0] issue_age_next;
  logic issue_run;

  // pipeline, stage n holds a cell n cycles after its issue
  logic [STAGES:1] stage_valid_r;
  zk_cell_t cell_r[STAGES:1];
  zk_btag_t btag_r[STAGES:1];
  logic [STAGES:1] run_r;
  logic [3:1] first_r;
  logic [4:1] fresh_r;
  logic [STAGES:1] cell_ok_r;
  logic [AGE_W-1:0] age_r[STAGES:1];
  logic [SEG_W-1:0] segment_r[STAGES:1];
  logic [CARRIER_W-1:0] carrier_r[STAGES:1];
  logic [ICODE_W-1:0] icode_r[STAGES:1];
  logic [FACTOR_W-1:0] factor_r;
  logic [DELAY_W-1:0] delay_r[STAGES:3];
  logic [POINTER_W-1:0] pointer_raw_r;
  logic [OFFSET_W-1:0] base_r;
  logic [OFFSET_W-1:0] offset_r;
  logic [POINTER_W-1:0] pointer_next_r;
  logic [ADDR_W-1:0] address_r[STAGES:6];
  logic [WORD_W-1:0] word_r;
  logic [WORD_W-1:0] word_new_r;
  zk_cell_t old_cell_r;
  logic [OFFSET_W-1:0] prefix_r;
  logic [STAGES:3] use_ram_r;

  // unit clock, see the activity term below
  logic clk;
  logic activity;

  zk_idle_cg u_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(dp_rst_n),
      .i_test_mode(i_test_mode),
      .i_activity(activity),
      .o_clk     (clk)
  );

  // input register, the carrier within the segment is formed in the second cycle and
  // again after a configuration load, because the mode may have changed
  assign o_in_ready = dp_rst_n && table_ready && !in_valid_r;

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      in_valid_r   <= 1'b0;
      in_indexed_r <= 1'b0;
    end else if ((i_in_valid && o_in_ready) || issue || config_load ||
                 (in_valid_r && !in_indexed_r)) begin
      in_valid_r   <= (i_in_valid && o_in_ready) || (in_valid_r && !issue);
      in_indexed_r <= in_valid_r && !issue && !config_load;
    end
  end

  always_ff @(posedge clk) begin
    if (i_in_valid && o_in_ready) begin
      in_data_r <= i_in_data;
      in_cell_index_r <= i_in_tag.carrier;
      in_segment_r <= i_in_tag.segment;
      in_layer_r <= i_in_tag.layer;
      in_frame_start_r <= i_in_tag.frame_start;
      in_frame_r <= i_in_tag.frame;
      in_epoch_r <= i_in_tag.epoch;
      in_cell_ok_r <= i_in_tag.valid;
    end
  end

  assign in_segment  = SEG_W'(in_segment_r);
  assign in_seg_base = seg_first_carrier[in_segment] << mode;
  assign in_offset   = J_W'(in_cell_index_r - in_seg_base);

  always_ff @(posedge clk) begin
    if (in_valid_r && !in_indexed_r) begin
      in_carrier_r <= in_offset;
    end
  end

  // configuration loads on the first cell and on a frame start with a new epoch or mode
  assign pipe_empty = (stage_valid_r == '0);
  assign need_load = in_valid_r && (!configured ||
      (in_frame_start_r && (in_epoch_r != epoch || i_mode != mode)));
  assign config_load = need_load && pipe_empty && !config_busy;

  zk_tdi_config #(
      .SEGMENTS  (SEGMENTS),
      .LAYERS    (LAYERS),
      .BANKS     (BANKS),
      .BANK_CELLS(BANK_CELLS),
      .REGION    (REGION),
      .KSUM_W    (KSUM_W)
  ) u_config (
      .i_clk       (clk),
      .i_rst_n     (dp_rst_n),
      .i_load      (config_load),
      .i_mode      (i_mode),
      .i_set       (i_param_sets[in_epoch_r[0]]),
      .i_epoch     (in_epoch_r),
      .i_factor_sum(factor_sum),
      .o_busy      (config_busy),
      .o_configured(configured),
      .o_mode      (mode),
      .o_epoch     (epoch),
      .o_seg_active(seg_active),
      .o_seg_layer (seg_layer),
      .o_seg_icode (seg_icode),
      .o_seg_error (seg_error),
      .o_restart   (config_restart),
      .o_bank_sleep(bank_sleep)
  );

  // issue, at most one cell per four clocks and never past the output buffer
  assign issue = dp_rst_n && in_valid_r && in_indexed_r && !need_load && !config_busy && (gap_r == '0) &&
      (int'(credits_r) < FIFO_DEPTH);

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      gap_r <= '0;
    end else if (issue || gap_r != '0) begin
      gap_r <= issue ? 3'(ISSUE_GAP - 1) : gap_r - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      credits_r <= '0;
    end else if (issue != out_pop) begin
      credits_r <= issue ? credits_r + 1'b1 : credits_r - 1'b1;
    end
  end

  // segment state at issue, a pending restart takes effect at the segment's first carrier
  assign issue_first = (in_carrier_r == '0);
  assign issue_pending = seg_pending_r[in_segment];
  assign issue_age = seg_age_r[in_segment];

  always_comb begin
    if (issue_pending) begin
      issue_age_next = '0;
    end else if (issue_age == '1) begin
      issue_age_next = issue_age;
    end else begin
      issue_age_next = issue_age + 1'b1;
    end
  end

  assign issue_run = seg_active[in_segment] && !seg_error[in_segment] &&
      (issue_first || !issue_pending);

  function automatic logic restart_of_layer(input zk_layer_e layer);
    logic restart;
    case (layer)
      LAYER_A:    restart = i_layer_restart[0];
      LAYER_B:    restart = i_layer_restart[1];
      LAYER_C:    restart = i_layer_restart[2];
      LAYER_NULL: restart = 1'b0;
      default:    restart = 1'b0;
    endcase
    return restart;
  endfunction

  for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_segment_state
    logic issued_here;
    logic layer_restart;
    assign issued_here   = issue && (int'(in_segment) == segment);
    assign layer_restart = seg_active[segment] && restart_of_layer(seg_layer[segment]);

    // an invalid input cell restarts its segment so that it never leaves as valid
    always_ff @(posedge clk) begin
      if (!dp_rst_n) begin
        seg_pending_r[segment] <= 1'b1;
      end else if (issued_here || config_restart[segment] || layer_restart) begin
        seg_pending_r[segment] <= config_restart[segment] || layer_restart ||
            !in_cell_ok_r || (issue_pending && !issue_first);
      end
    end

    always_ff @(posedge clk) begin
      if (!dp_rst_n) begin
        seg_age_r[segment] <= '0;
      end else if (issued_here && issue_first) begin
        seg_age_r[segment] <= issue_age_next;
      end
    end
  end

  // stage 1: the table read was issued with the cell
  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      stage_valid_r <= '0;
    end else if (issue || stage_valid_r != '0) begin
      stage_valid_r <= {stage_valid_r[STAGES-1:1], issue};
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      cell_r[1] <= in_data_r;
      btag_r[1].layer <= in_layer_r;
      btag_r[1].frame_start <= in_frame_start_r;
      btag_r[1].frame <= in_frame_r;
      btag_r[1].epoch <= in_epoch_r;
      btag_r[1].valid <= 1'b0;
      cell_ok_r[1] <= in_cell_ok_r;
      run_r[1] <= issue_run;
      first_r[1] <= issue_first;
      age_r[1] <= issue_first ? issue_age_next : issue_age;
      fresh_r[1] <= issue_first ? (issue_age_next == '0) : (issue_age == '0);
      segment_r[1] <= in_segment;
      carrier_r[1] <= in_cell_index_r;
      icode_r[1] <= seg_icode[in_segment];
    end
  end

  for (genvar stage = 2; stage <= STAGES; stage++) begin : g_carry
    always_ff @(posedge clk) begin
      if (stage_valid_r[stage-1]) begin
        cell_r[stage] <= cell_r[stage-1];
        btag_r[stage] <= btag_r[stage-1];
        cell_ok_r[stage] <= cell_ok_r[stage-1];
        run_r[stage] <= run_r[stage-1];
        age_r[stage] <= age_r[stage-1];
        segment_r[stage] <= segment_r[stage-1];
        carrier_r[stage] <= carrier_r[stage-1];
        icode_r[stage] <= icode_r[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_r[1]) first_r[2] <= first_r[1];
    if (stage_valid_r[2]) first_r[3] <= first_r[2];
    for (int stage = 2; stage <= 4; stage++) begin
      if (stage_valid_r[stage-1]) fresh_r[stage] <= fresh_r[stage-1];
    end
  end

  // stage 2: delay factor registered from the table
  always_ff @(posedge clk) begin
    if (stage_valid_r[1]) begin
      factor_r <= table_factor;
    end
  end

  // stage 3: delay, and the pointer read unless the line is fresh
  logic [DELAY_W-1:0] delay;
  assign delay = (icode_r[2] == '0) ? '0 : DELAY_W'(factor_r) << interleave_shift(mode, icode_r[2]);

  always_ff @(posedge clk) begin
    if (stage_valid_r[2]) begin
      delay_r[3]   <= delay;
      use_ram_r[3] <= run_r[2] && (delay != '0);
    end
  end

  for (genvar stage = 4; stage <= STAGES; stage++) begin : g_carry_delay
    always_ff @(posedge clk) begin
      if (stage_valid_r[stage-1]) begin
        delay_r[stage]   <= delay_r[stage-1];
        use_ram_r[stage] <= use_ram_r[stage-1];
      end
    end
  end

  logic pointer_read;
  logic pointer_write;
  logic [POINTER_W-1:0] pointer_rdata;
  assign pointer_read = dp_rst_n && stage_valid_r[2] && run_r[2] && (delay != '0) && !fresh_r[2];

  // stage 4: pointer registered, sub-region base from the running prefix
  logic [OFFSET_W-1:0] prefix_base;
  assign prefix_base = first_r[3] ? '0 : prefix_r;

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      prefix_r <= '0;
    end else if (stage_valid_r[3]) begin
      prefix_r <= prefix_base + OFFSET_W'(delay_r[3]);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_r[3]) begin
      pointer_raw_r <= pointer_rdata;
      base_r <= prefix_base;
    end
  end

  // stage 5: pointer step and offset in the region
  logic [POINTER_W-1:0] pointer;
  logic [POINTER_W-1:0] pointer_step;
  assign pointer = fresh_r[4] ? '0 : pointer_raw_r;
  assign pointer_step = pointer + 1'b1;

  always_ff @(posedge clk) begin
    if (stage_valid_r[4]) begin
      pointer_next_r <= (pointer_step == delay_r[4]) ? '0 : pointer_step;
      offset_r <= base_r + OFFSET_W'(pointer);
    end
  end

  // stage 6: cell address, pointer write
  assign pointer_write = dp_rst_n && stage_valid_r[5] && use_ram_r[5];

  logic [ADDR_W-1:0] address;
  assign address = seg_start[segment_r[5]] + offset_r;

  always_ff @(posedge clk) begin
    if (stage_valid_r[5]) begin
      address_r[6] <= address;
    end
  end

  for (genvar stage = 7; stage <= STAGES; stage++) begin : g_carry_address
    always_ff @(posedge clk) begin
      if (stage_valid_r[stage-1]) begin
        address_r[stage] <= address_r[stage-1];
      end
    end
  end

  zk_spram #(
      .DEPTH(POINTER_DEPTH),
      .WIDTH(POINTER_W)
  ) u_pointer_ram (
      .i_clk  (clk),
      .i_test_mode(i_test_mode),
      .i_ce   (pointer_read || pointer_write),
      .i_we   (pointer_write),
      .i_addr (pointer_write ? carrier_r[5][POINTER_ADDR_W-1:0] : carrier_r[2][POINTER_ADDR_W-1:0]),
      .i_wdata(pointer_next_r),
      .o_rdata(pointer_rdata),
      .i_sleep(1'b0)
  );

  // stages 6 to 9: read the word, merge the new cell, write it back
  // every bank has its own word address and enables, registered a cycle ahead of the access,
  // so that no select sits between a flop and the address pins of the bank's macros
  logic read_next;
  logic write_next;
  logic [ADDR_W-1:0] access_address;
  logic [BANK_W-1:0] access_bank;
  logic [BANKS-1:0] bank_ce_r;
  logic [BANKS-1:0] bank_we_r;
  logic [WORD_ADDR_W-1:0] bank_word_r[BANKS];
  logic [BANKS-1:0] bank_ce;
  logic [WORD_W-1:0] bank_rdata[BANKS];
  logic [LANE_W-1:0] merge_lane;

  assign read_next = stage_valid_r[5] && use_ram_r[5];
  assign write_next = stage_valid_r[8] && use_ram_r[8];
  assign access_address = write_next ? address_r[8] : address;
  assign access_bank = BANK_W'(access_address >> $clog2(BANK_CELLS));
  assign merge_lane = LANE_W'(address_r[8]);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic selected;
    assign selected = (read_next || write_next) && int'(access_bank) == bank;

    always_ff @(posedge clk) begin
      if (!dp_rst_n) begin
        bank_ce_r[bank] <= 1'b0;
        bank_we_r[bank] <= 1'b0;
      end else if (selected || bank_ce_r[bank]) begin
        bank_ce_r[bank] <= selected;
        bank_we_r[bank] <= selected && write_next;
      end
    end

    always_ff @(posedge clk) begin
      if (selected) begin
        bank_word_r[bank] <= WORD_ADDR_W'(access_address >> LANE_W);
      end
    end

    // the enable is gated by reset as well, because it holds noise until the first reset edge
    assign bank_ce[bank] = dp_rst_n && bank_ce_r[bank];

    zk_spram #(
        .DEPTH(WORDS),
        .WIDTH(WORD_W)
    ) u_cells (
        .i_clk  (clk),
        .i_test_mode(i_test_mode),
        .i_ce   (bank_ce[bank]),
        .i_we   (bank_we_r[bank]),
        .i_addr (bank_word_r[bank]),
        .i_wdata(word_new_r),
        .o_rdata(bank_rdata[bank]),
        .i_sleep(bank_sleep[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (stage_valid_r[7] && use_ram_r[7]) begin
      word_r <= bank_rdata[BANK_W'(address_r[7]>>$clog2(BANK_CELLS))];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_r[8] && use_ram_r[8]) begin
      word_new_r <= word_r;
      word_new_r[int'(merge_lane)*CELL_W+:CELL_W] <= cell_r[8];
      old_cell_r <= word_r[int'(merge_lane)*CELL_W+:CELL_W];
    end
  end

  // output, valid once the line has filled since the restart
  zk_cell_t out_cell;
  zk_btag_t out_btag;
  always_comb begin
    out_cell = use_ram_r[9] ? old_cell_r : cell_r[9];
    out_btag = btag_r[9];
    out_btag.valid = run_r[9] && (age_r[9] >= delay_r[9]) && ((delay_r[9] != '0) || cell_ok_r[9]);
  end

  zk_cell_t fifo_cell_r[FIFO_DEPTH];
  zk_btag_t fifo_btag_r[FIFO_DEPTH];
  logic [FIFO_W-1:0] fifo_write_r;
  logic [FIFO_W-1:0] fifo_read_r;
  logic [FIFO_W:0] fifo_count_r;
  logic fifo_push;

  assign fifo_push = stage_valid_r[STAGES];
  assign out_pop   = o_out_valid && i_out_ready;

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_cell_r[fifo_write_r] <= out_cell;
      fifo_btag_r[fifo_write_r] <= out_btag;
    end
  end

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      fifo_write_r <= '0;
      fifo_read_r  <= '0;
      fifo_count_r <= '0;
    end else if (fifo_push || out_pop) begin
      if (fifo_push) fifo_write_r <= fifo_write_r + 1'b1;
      if (out_pop) fifo_read_r <= fifo_read_r + 1'b1;
      if (fifo_push != out_pop)
        fifo_count_r <= fifo_push ? fifo_count_r + 1'b1 : fifo_count_r - 1'b1;
    end
  end

  assign o_out_valid = dp_rst_n && (fifo_count_r != '0);
  assign o_out_data  = fifo_cell_r[fifo_read_r];
  assign o_out_tag   = fifo_btag_r[fifo_read_r];

  // table
  zk_tdi_table #(
      .STRIDE        (STRIDE),
      .CARRIERS_MODE1(CARRIERS_MODE1)
  ) u_table (
      .i_clk       (clk),
      .i_rst_n     (i_rst_n),
      .i_test_mode (i_test_mode),
      .i_tbus_req  (i_tbus_req),
      .o_tbus_rsp  (o_tbus_rsp),
      .i_dp_read   (issue),
      .i_dp_mode   (mode),
      .i_dp_carrier(in_carrier_r),
      .o_dp_factor (table_factor),
      .i_in_use    (configured),
      .i_use_mode  (mode),
      .i_hold      (config_busy),
      .o_factor_sum(factor_sum),
      .o_ready     (table_ready),
      .o_access    (table_access)
  );

  // work in flight: a cell waiting or in the pipeline, the issue gap, a bank
  // access, a configuration load or restart, the output buffer, the table clear
  // after reset and table-bus requests
  assign activity = i_in_valid || in_valid_r || (gap_r != '0) || (stage_valid_r != '0)
      || (bank_ce_r != '0) || config_busy || (config_restart != '0) || o_out_valid
      || (|i_layer_restart) || !table_ready || i_tbus_req.valid || o_tbus_rsp.ack;

  // RAM chip enables
  logic [2:0] access_step;
  assign access_step = 3'(table_access) + 3'(pointer_read || pointer_write) + 3'(|bank_ce);

  logic [31:0] access_count_r;
  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      access_count_r <= '0;
    end else if (access_step != '0) begin
      access_count_r <= access_count_r + 32'(access_step);
    end
  end

  assign o_access_count  = access_count_r;
  assign o_segment_error = seg_error;
  assign o_bank_sleep    = bank_sleep;

`ifndef SYNTHESIS
  // carriers of a segment arrive in order from zero
  logic last_known_r;
  logic [SEG_W-1:0] last_segment_r;
  logic [J_W-1:0] last_carrier_r;
  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      last_known_r <= 1'b0;
    end else if (issue) begin
      last_known_r   <= 1'b1;
      last_segment_r <= in_segment;
      last_carrier_r <= in_carrier_r;
    end
  end

  a_carrier_order :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (issue && !issue_first && last_known_r) |->
      (in_segment == last_segment_r && in_carrier_r == last_carrier_r + 1'b1));

  logic [POINTER_W-1:0] checked_pointer;
  assign checked_pointer = pointer;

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
  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      fifo_push |-> (int'(fifo_count_r) < FIFO_DEPTH || out_pop));
  a_segment_range :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      in_valid_r |-> (int'(in_segment_r) < SEGMENTS));
  a_carrier_range :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (in_valid_r && in_indexed_r) |-> (int'(in_carrier_r) < (CARRIERS_MODE1 << int'(mode))));
  a_layer_matches :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (issue && seg_active[in_segment]) |-> (in_layer_r == seg_layer[in_segment]));
  // every pointer stays inside its delay line
  a_pointer_below_delay :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (stage_valid_r[4] && use_ram_r[4]) |-> (checked_pointer < delay_r[4]));
  a_inside_region :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (stage_valid_r[5] && use_ram_r[5]) |-> (int'(offset_r) < REGION));
  a_no_access_asleep :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) (bank_ce & bank_sleep) == '0);
  a_one_port_use :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      !(read_next && write_next) && !(pointer_read && pointer_write));
  a_one_bank_enabled :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) $onehot0(bank_ce_r));
  a_config_only_empty :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) config_busy |-> pipe_empty);
`endif

endmodule
