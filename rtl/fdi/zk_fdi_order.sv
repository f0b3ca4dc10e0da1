module zk_fdi_order
  import zk_pkg::*;
  import zk_fdi_pkg::*;
#(
    parameter  int SEGMENTS = zk_build_pkg::SEGMENTS,
    localparam int ADDR_W   = $clog2(SEGMENTS * SEG_CELLS_MAX)
) (
    input logic i_clk,
    input logic i_dp_rst_n,

    // symbol waiting in the read half
    input  logic                          i_pending,
    input  zk_fdi_config_t                i_config,
    input  zk_fdi_meta_t                  i_meta,
    input  logic           [SEGMENTS-1:0] i_received,
    output logic                          o_done,

    // output buffer room
    input  logic i_credit,
    output logic o_issue,

    // randomization table
    output logic                          o_table_read,
    output logic        [RAND_ADDR_W-1:0] o_table_addr,
    input  zk_fdi_pos_t                   i_table_position,

    // symbol RAM read and the cell it returns
    output logic                       o_ram_read,
    output logic          [ADDR_W-1:0] o_ram_addr,
    output logic                       o_cell_valid,
    output logic                       o_cell_source_ok,
    output zk_tag_t                    o_cell_tag,
    output zk_fdi_class_t              o_cell_class,
    output logic                       o_busy
);

  localparam int LAST_SEGMENT = SEGMENTS - 1;
  localparam int WIDE_W = CARRIER_W;

  typedef enum logic [2:0] {
    R_IDLE,
    R_SETUP,
    R_SEGMENT,
    R_RUN,
    R_FINISH
  } read_state_e;

  read_state_e state_r;
  zk_mode_e mode_r;
  zk_param_set_t set_r;
  zk_fdi_meta_t meta_r;
  logic [SEGMENTS-1:0] received_r;
  logic first_r;

  // segment and position counters of the output cell
  zk_segment_t segment_r;
  zk_fdi_pos_t index_r;
  zk_fdi_count_t qsegment_r;
  zk_fdi_pos_t qposition_r;
  zk_fdi_group_t group_r;
  zk_layer_e layer_r;
  zk_fdi_class_t class_r;
  zk_carrier_t carrier_r;

  zk_fdi_pos_t nc;
  assign nc = data_carriers(mode_r);

  // segment times nc as (3 s) << (5 + mode)
  function automatic logic [WIDE_W-1:0] segment_base(input zk_segment_t segment,
                                                     input zk_mode_e mode);
    logic [WIDE_W-1:0] triple;
    triple = WIDE_W'({segment, 1'b0}) + WIDE_W'(segment);
    return triple << (5 + int'(mode));
  endfunction

  function automatic logic received_at(input logic [SEGMENTS-1:0] received,
                                       input zk_segment_t segment);
    logic result;
    result = 1'b0;
    for (int index = 0; index < SEGMENTS; index++) begin
      if (segment == SEGMENT_W'(unsigned'(index))) begin
        result = received[index];
      end
    end
    return result;
  endfunction

  // group layout of the symbol
  logic layout_partial;
  logic [LAYERS_MAX-1:0] layout_coherent;
  zk_fdi_count_t [LAYERS_MAX-1:0] layout_end;
  zk_fdi_group_t layout_group[2];

  zk_fdi_layout u_layout (
      .i_clk      (i_clk),
      .i_load     (state_r == R_SETUP),
      .i_set      (set_r),
      .o_partial  (layout_partial),
      .o_coherent (layout_coherent),
      .o_layer_end(layout_end),
      .o_group    (layout_group)
  );

  // segment set-up
  logic segment_assigned;
  logic segment_out;
  logic segment_alone;
  logic segment_last;
  int unsigned segment_layer;
  zk_fdi_group_t segment_group;
  zk_fdi_offset_t segment_offset;
  zk_fdi_count_t segment_k;

  always_comb begin
    if (segment_r < SEGMENT_W'(layout_end[0])) begin
      segment_layer = 0;
    end else if (segment_r < SEGMENT_W'(layout_end[1])) begin
      segment_layer = 1;
    end else begin
      segment_layer = 2;
    end
    segment_assigned = segment_r < SEGMENT_W'(layout_end[2]);
    segment_out = segment_assigned && received_at(received_r, segment_r);
    segment_alone = layout_partial && (segment_r == '0);
    segment_last = (segment_r == SEGMENT_W'(unsigned'(LAST_SEGMENT)));
    segment_group = layout_group[layout_coherent[segment_layer]];
    segment_offset = zk_fdi_offset_t'(segment_group.offset[segment_layer]);
    segment_k = COUNT_W'(unsigned'(zk_fdi_offset_t'({2'b00, segment_r}) - segment_offset));
    if (segment_alone) begin
      segment_group = GROUP_ALONE;
      segment_k = '0;
    end
  end

  // a qpsk or 16qam segment of a mixed coherent group was equalized on the 64qam scale
  zk_mod_e segment_mod;
  zk_fdi_class_t segment_class;

  assign segment_mod = set_r.layer[segment_layer].modulation;

  always_comb begin
    segment_class.modulation = segment_mod;
    segment_class.rescale = coherent_group_mixed(set_r) && !segment_alone &&
        (segment_mod == MOD_QPSK || segment_mod == MOD_16QAM);
  end

  // counter step, compare and subtract for q div nc and q mod nc
  logic issue;
  logic segment_done;
  logic [POS_W:0] qsum;
  logic qwrap;

  assign issue = i_dp_rst_n && (state_r == R_RUN) && i_credit;
  assign segment_done = (index_r == nc - 1'b1);
  assign qsum = {1'b0, qposition_r} + (POS_W + 1)'(group_r.size);
  assign qwrap = (qsum >= {1'b0, nc});

  // read stages
  logic [READ_STAGES:1] valid_r;
  zk_tag_t tag_r[1:READ_STAGES];
  zk_fdi_class_t cell_class_r[1:READ_STAGES];
  logic pipe_busy;

  assign pipe_busy = |valid_r[READ_STAGES-1:1];
  assign o_done = (state_r == R_FINISH) && !pipe_busy;
  assign o_busy = (state_r != R_IDLE) || (valid_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) begin
      state_r <= R_IDLE;
    end else begin
      case (state_r)
        R_IDLE: begin
          if (i_pending) begin
            state_r <= R_SETUP;
          end
        end
        R_SETUP: state_r <= R_SEGMENT;
        R_SEGMENT: begin
          if (segment_out) begin
            state_r <= R_RUN;
          end else if (segment_last) begin
            state_r <= R_FINISH;
          end
        end
        R_RUN: begin
          if (issue && segment_done) begin
            state_r <= segment_last ? R_FINISH : R_SEGMENT;
          end
        end
        R_FINISH: begin
          if (!pipe_busy) begin
            state_r <= R_IDLE;
          end
        end
        default: state_r <= R_IDLE;
      endcase
    end
  end

  // symbol fields, taken when the readout starts
  always_ff @(posedge i_clk) begin
    if (state_r == R_IDLE && i_pending) begin
      mode_r     <= i_config.mode;
      set_r      <= i_config.set;
      meta_r     <= i_meta;
      received_r <= i_received;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) begin
      first_r <= 1'b0;
    end else if ((state_r == R_IDLE && i_pending) || issue) begin
      first_r <= (state_r == R_IDLE);
    end
  end

  // first cell of each layer, which carries the frame start because later units start
  // every layer on a frame start of its own
  logic layer_first_r;

  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) begin
      layer_first_r <= 1'b0;
    end else if ((state_r == R_SEGMENT && segment_out) || issue) begin
      layer_first_r <= !issue && (first_r || zk_layer_e'(segment_layer) != layer_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == R_SETUP) begin
      segment_r <= '0;
    end else if ((state_r == R_SEGMENT && !segment_out && !segment_last) ||
                 (issue && segment_done && !segment_last)) begin
      segment_r <= segment_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == R_SEGMENT && segment_out) begin
      index_r     <= '0;
      qsegment_r  <= '0;
      qposition_r <= POS_W'(segment_k);
      group_r     <= segment_group;
      layer_r     <= zk_layer_e'(segment_layer);
      class_r     <= segment_class;
      carrier_r   <= segment_base(segment_r, mode_r);
    end else if (issue) begin
      index_r     <= index_r + 1'b1;
      qsegment_r  <= qsegment_r + zk_fdi_count_t'(qwrap);
      qposition_r <= qwrap ? POS_W'(qsum - {1'b0, nc}) : POS_W'(qsum);
      carrier_r   <= carrier_r + 1'b1;
    end
  end

  assign o_issue = issue;

  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) begin
      valid_r <= '0;
    end else if (issue || (|valid_r)) begin
      valid_r <= {valid_r[READ_STAGES-1:1], issue};
    end
  end

  // tag of the output cell
  zk_tag_t issue_tag;
  always_comb begin
    issue_tag              = '0;
    issue_tag.symbol_start = first_r;
    issue_tag.frame_start  = layer_first_r && meta_r.frame_start;
    issue_tag.frame        = meta_r.frame;
    issue_tag.symbol       = meta_r.symbol;
    issue_tag.carrier      = carrier_r;
    issue_tag.segment      = segment_r;
    issue_tag.kind         = KIND_DATA;
    issue_tag.layer        = layer_r;
    issue_tag.epoch        = meta_r.epoch;
    issue_tag.impulse      = meta_r.impulse;
    issue_tag.valid        = meta_r.valid;
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      tag_r[1] <= issue_tag;
      cell_class_r[1] <= class_r;
    end
    for (int stage = 2; stage <= READ_STAGES; stage++) begin
      if (valid_r[stage-1]) begin
        tag_r[stage] <= tag_r[stage-1];
        cell_class_r[stage] <= cell_class_r[stage-1];
      end
    end
  end

  // stage 1: group lookup, G[x] = x + offset of its layer range
  zk_fdi_count_t qsegment1_r;
  zk_fdi_pos_t   qposition1_r;

  always_ff @(posedge i_clk) begin
    if (issue) begin
      qsegment1_r  <= qsegment_r;
      qposition1_r <= qposition_r;
    end
  end

  // group_r changes only in R_SEGMENT, one cycle after the segment's last issue
  int unsigned range_layer;
  zk_segment_t source_segment;

  always_comb begin
    if (group_r.member[2] && qsegment1_r >= group_r.prefix[2]) begin
      range_layer = 2;
    end else if (group_r.member[1] && qsegment1_r >= group_r.prefix[1]) begin
      range_layer = 1;
    end else begin
      range_layer = 0;
    end
    source_segment = SEGMENT_W'(unsigned'(zk_fdi_offset_t'({2'b00, qsegment1_r}) +
                                         zk_fdi_offset_t'(group_r.offset[range_layer])));
  end

  // stage 2: undo the rotation by the source segment
  zk_segment_t source2_r;
  zk_fdi_pos_t qposition2_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      source2_r    <= source_segment;
      qposition2_r <= qposition1_r;
    end
  end

  zk_fdi_pos_t rotated;
  assign rotated = (qposition2_r >= POS_W'(source2_r)) ? qposition2_r - POS_W'(source2_r) :
      qposition2_r + nc - POS_W'(source2_r);

  // stage 3: table read
  zk_fdi_pos_t rotated3_r;
  logic [WIDE_W-1:0] base3_r;
  logic source_ok3_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      rotated3_r   <= rotated;
      base3_r      <= segment_base(source2_r, mode_r);
      source_ok3_r <= received_at(received_r, source2_r);
    end
  end

  assign o_table_read = i_dp_rst_n && valid_r[3];
  assign o_table_addr = {mode_r, rotated3_r};

  // stage 4: table data arrives
  logic [WIDE_W-1:0] base4_r;
  logic source_ok4_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      base4_r      <= base3_r;
      source_ok4_r <= source_ok3_r;
    end
  end

  // stage 5: position registered
  zk_fdi_pos_t position5_r;
  logic [WIDE_W-1:0] base5_r;
  logic source_ok5_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[4]) begin
      position5_r  <= i_table_position;
      base5_r      <= base4_r;
      source_ok5_r <= source_ok4_r;
    end
  end

  // stage 6: symbol RAM read
  // the small build keeps only the low address bits, a valid source is below its depth
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WIDE_W-1:0] address5;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ADDR_W-1:0] address6_r;
  logic source_ok6_r;

  assign address5 = base5_r + WIDE_W'(position5_r);

  always_ff @(posedge i_clk) begin
    if (valid_r[5]) begin
      address6_r   <= address5[ADDR_W-1:0];
      source_ok6_r <= source_ok5_r;
    end
  end

  assign o_ram_read = i_dp_rst_n && valid_r[6] && source_ok6_r;
  assign o_ram_addr = address6_r;

  // stage 7: cell data from the RAM
  logic source_ok7_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[6]) begin
      source_ok7_r <= source_ok6_r;
    end
  end

  assign o_cell_valid = valid_r[READ_STAGES];
  assign o_cell_source_ok = source_ok7_r;
  assign o_cell_class = cell_class_r[READ_STAGES];
  always_comb begin
    o_cell_tag = tag_r[READ_STAGES];
    o_cell_tag.valid = tag_r[READ_STAGES].valid && source_ok7_r;
  end

`ifndef SYNTHESIS
  a_qsegment_in_group :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
      issue |-> (qsegment_r < group_r.size));
  a_layer_first_at_segment_start :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
      (issue && layer_first_r) |-> (index_r == '0));
  a_position_in_segment :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n) issue |-> (qposition_r < nc));
  a_table_position_in_segment :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
      (valid_r[4] && source_ok4_r) |-> (i_table_position < nc));
  a_source_in_symbol :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
      valid_r[1] |-> (int'(source_segment) < SEGMENTS_MAX));
  a_ram_address_in_range :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
      o_ram_read |-> (int'(address6_r) < SEGMENTS * int'(nc)));
`endif

endmodule
