module zk_tmcc_frame
  import zk_build_pkg::*;
  import zk_pkg::*;
  import zk_regs_pkg::*;
  import zk_tmcc_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_dp_rst_n,
    input  logic                                        i_gi_lock,
    input  logic                                        i_symbol_valid,
    input  zk_tmcc_symbol_t                             i_symbol,
    input  zk_tmcc_segment_bits_t                       i_segment_bits,
    input  zk_tmcc_layout_e       [CHOICE_SEGMENTS-1:0] i_known,
    input  logic                  [                3:0] i_sync_tolerance,
    input  logic                  [                3:0] i_hyst_frame,
    // only the frame force fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  zk_force_t                                   i_force,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                        i_commit,
    output logic                                        o_frame_valid,
    output logic                                        o_frame_tracked,
    output logic                                        o_frame_load,
    output logic                                        o_frame_force,
    output logic                  [                7:0] o_frame_seq,
    output logic                  [                7:0] o_frame_symbol,
    output logic                                        o_frame_lock,
    output zk_tmcc_layout_e       [CHOICE_SEGMENTS-1:0] o_choice,
    output logic                                        o_parse,
    output logic                                        o_boundary,
    output logic                  [      TMCC_BITS-1:0] o_bits,
    output zk_tmcc_erased_t                             o_erased,
    output logic                                        o_raw_valid,
    output logic                                        o_busy
);

  localparam zk_symbol_t INDEX_SYNC = zk_symbol_t'(SYNC_INDEX);
  localparam zk_symbol_t INDEX_TYPE = zk_symbol_t'(TYPE_INDEX);
  localparam logic [4:0] RUN_FULL = 5'(HEAD_BITS);
  localparam zk_symbol_t INDEX_PARSE = zk_symbol_t'(PARSE_INDEX);
  localparam zk_symbol_t INDEX_LAST = zk_symbol_t'(LAST_INDEX);

  typedef enum logic [1:0] {
    SEARCH,
    CONFIRM,
    LOCK
  } state_e;

  logic rst_n;
  assign rst_n = i_rst_n && i_dp_rst_n;

  function automatic logic [4:0] ones(input logic [15:0] word);
    logic [4:0] count;
    count = '0;
    for (int index = 0; index < 16; index++) begin
      count = count + 5'(word[index]);
    end
    return count;
  endfunction

  // stage a: bit history
  logic                   a_valid_r;
  zk_tmcc_symbol_t        a_symbol_r;
  logic            [15:0] history_r;
  logic            [15:0] erased_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      a_valid_r <= 1'b0;
      history_r <= '0;
      erased_r  <= '1;
    end else begin
      a_valid_r <= i_symbol_valid;
      if (i_symbol_valid) begin
        history_r <= {history_r[14:0], i_symbol.bit_value};
        erased_r  <= {erased_r[14:0], i_symbol.erased};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_symbol_valid) begin
      a_symbol_r <= i_symbol;
    end
  end

  // per-segment heads under both layouts, B1 to B19, with the run of unerased bits
  logic [HEAD_BITS-1:0] head_r[2][CHOICE_SEGMENTS];
  logic [          4:0] run_r [2][CHOICE_SEGMENTS];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int layout = 0; layout < 2; layout++) begin
        for (int segment = 0; segment < CHOICE_SEGMENTS; segment++) begin
          run_r[layout][segment] <= '0;
        end
      end
    end else if (i_symbol_valid) begin
      for (int layout = 0; layout < 2; layout++) begin
        for (int segment = 0; segment < CHOICE_SEGMENTS; segment++) begin
          if (i_segment_bits.erased[layout][segment]) begin
            run_r[layout][segment] <= '0;
          end else if (run_r[layout][segment] != RUN_FULL) begin
            run_r[layout][segment] <= run_r[layout][segment] + 5'd1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_symbol_valid) begin
      for (int layout = 0; layout < 2; layout++) begin
        for (int segment = 0; segment < CHOICE_SEGMENTS; segment++) begin
          head_r[layout][segment] <= {
            head_r[layout][segment][HEAD_BITS-2:0], i_segment_bits.bit_value[layout][segment]
          };
        end
      end
    end
  end

  // stage b: sync word errors
  logic                  b_valid_r;
  zk_tmcc_symbol_t       b_symbol_r;
  logic            [4:0] b_errors_r [2];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= a_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_valid_r) begin
      b_symbol_r <= a_symbol_r;
      b_errors_r[0] <= ones((history_r ^ SYNC_W0) | erased_r);
      b_errors_r[1] <= ones((history_r ^ ~SYNC_W0) | erased_r);
    end
  end

  // exact heads of the segments that the set in use gives no layout
  logic [CHOICE_SEGMENTS-1:0] b_head_r[2][2];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int polarity = 0; polarity < 2; polarity++) begin
        for (int layout = 0; layout < 2; layout++) begin
          b_head_r[polarity][layout] <= '0;
        end
      end
    end else if (a_valid_r) begin
      for (int polarity = 0; polarity < 2; polarity++) begin
        for (int layout = 0; layout < 2; layout++) begin
          for (int segment = 0; segment < CHOICE_SEGMENTS; segment++) begin
            b_head_r[polarity][layout][segment] <= (run_r[layout][segment] == RUN_FULL) &&
                (i_known[segment] == LAYOUT_NONE) && (head_r[layout][segment] == {
              (polarity == 0) ? SYNC_W0 : ~SYNC_W0, (layout == 0) ? 3'b000 : 3'b111
            });
          end
        end
      end
    end
  end

  // stage c: lock and index
  logic             forced_r;
  state_e           state_r;
  state_e           state_nxt;
  zk_symbol_t       index_r;
  zk_symbol_t       index_nxt;
  logic             polarity_r;
  logic             polarity_nxt;
  logic       [3:0] failures_r;
  logic       [3:0] failures_nxt;
  logic             load_nxt;
  logic       [1:0] match;
  logic             pick;
  logic             expected;
  logic             taken_expected;
  zk_symbol_t       index_step;
  logic       [3:0] hysteresis;
  logic       [1:0] head_seen;
  logic             head_pick;
  logic             enter_nxt;

  assign match[0] = b_errors_r[0] <= 5'(i_sync_tolerance);
  assign match[1] = b_errors_r[1] <= 5'(i_sync_tolerance);
  assign pick = !match[0] || (match[1] && (b_errors_r[1] < b_errors_r[0]));

  assign expected = !polarity_r;

  // from a tolerance of 8 both words can match, and only the word taken counts
  assign taken_expected = match[expected] && (pick == expected);

  assign index_step = (index_r == INDEX_LAST) ? '0 : index_r + 1'b1;
  assign hysteresis = (i_hyst_frame == '0) ? 4'd1 : i_hyst_frame;

  // a segment head names index 19, with w0 taken first
  assign head_seen[0] = (b_head_r[0][0] | b_head_r[0][1]) != '0;
  assign head_seen[1] = (b_head_r[1][0] | b_head_r[1][1]) != '0;
  assign head_pick = !head_seen[0];

  always_comb begin
    state_nxt = state_r;
    index_nxt = index_step;
    polarity_nxt = polarity_r;
    failures_nxt = failures_r;
    load_nxt = 1'b0;
    enter_nxt = 1'b0;
    if (forced_r) begin
      state_nxt = SEARCH;
      index_nxt = b_symbol_r.symbol;
      failures_nxt = '0;
    end else begin
      case (state_r)
        SEARCH: begin
          if (match != 2'b00) begin
            state_nxt = CONFIRM;
            index_nxt = INDEX_SYNC;
            polarity_nxt = pick;
            enter_nxt = 1'b1;
          end else if (head_seen != 2'b00) begin
            state_nxt = CONFIRM;
            index_nxt = INDEX_TYPE;
            polarity_nxt = head_pick;
            enter_nxt = 1'b1;
          end
        end
        CONFIRM: begin
          if (index_step == INDEX_SYNC) begin
            if (taken_expected) begin
              state_nxt = LOCK;
              polarity_nxt = expected;
              failures_nxt = '0;
              load_nxt = 1'b1;
            end else begin
              state_nxt = SEARCH;
            end
          end
        end
        LOCK: begin
          if (index_step == INDEX_SYNC) begin
            polarity_nxt = expected;
            if (taken_expected) begin
              failures_nxt = '0;
            end else if (failures_r + 4'd1 >= hysteresis) begin
              state_nxt = SEARCH;
              failures_nxt = '0;
            end else begin
              failures_nxt = failures_r + 4'd1;
            end
          end
        end
        default: state_nxt = SEARCH;
      endcase
    end
  end

  // segment layout choice
  zk_tmcc_layout_e [CHOICE_SEGMENTS-1:0] choice_r;
  zk_tmcc_layout_e [CHOICE_SEGMENTS-1:0] choice_nxt;
  logic                                  choose;
  logic                                  choose_polarity;
  logic                                  either_polarity;

  always_comb begin
    choice_nxt = choice_r;
    choose = 1'b0;
    choose_polarity = polarity_r;
    either_polarity = forced_r;
    if (enter_nxt) begin
      choice_nxt = '{default: LAYOUT_NONE};
      choose = (match == 2'b00);
      choose_polarity = head_pick;
    end else if ((forced_r || (state_r != SEARCH)) && (index_nxt == INDEX_TYPE)) begin
      choose = 1'b1;
    end
    for (int segment = 0; segment < CHOICE_SEGMENTS; segment++) begin
      logic coherent;
      logic differential;
      coherent = b_head_r[choose_polarity][0][segment] ||
          (either_polarity && b_head_r[!choose_polarity][0][segment]);
      differential = b_head_r[choose_polarity][1][segment] ||
          (either_polarity && b_head_r[!choose_polarity][1][segment]);
      if (choose && (coherent != differential)) begin
        choice_nxt[segment] = coherent ? LAYOUT_COH : LAYOUT_DIF;
      end
    end
    if (!forced_r && (state_nxt == SEARCH)) begin
      choice_nxt = '{default: LAYOUT_NONE};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      choice_r <= '{default: LAYOUT_NONE};
    end else if (b_valid_r) begin
      choice_r <= choice_nxt;
    end
  end

  // a choice holds only while the frame timing is tracked
  assign o_choice = o_frame_tracked ? choice_r : '{default: LAYOUT_NONE};

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      forced_r   <= 1'b0;
      state_r    <= SEARCH;
      index_r    <= '0;
      polarity_r <= 1'b0;
      failures_r <= '0;
    end else begin
      if (i_commit) begin
        forced_r <= i_force.frame_en;
      end
      if (b_valid_r) begin
        state_r    <= state_nxt;
        index_r    <= index_nxt;
        polarity_r <= polarity_nxt;
        failures_r <= failures_nxt;
      end

      // symbols are missed while zk_sync is unlocked, so the frame is searched again
      if (!i_gi_lock && !forced_r) begin
        state_r    <= SEARCH;
        failures_r <= '0;
      end
    end
  end

  // frame timing to zk_pilot
  logic       load_r;
  logic       force_r;
  logic [7:0] seq_r;
  logic [7:0] announce_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      load_r     <= 1'b0;
      force_r    <= 1'b0;
      seq_r      <= '0;
      announce_r <= '0;
    end else begin
      force_r <= i_commit && i_force.frame_en;
      load_r  <= b_valid_r && load_nxt && !i_commit;
      if (i_commit && i_force.frame_en) begin
        announce_r <= i_force.frame_symbol;
      end else if (b_valid_r && load_nxt) begin
        seq_r      <= b_symbol_r.seq;
        announce_r <= INDEX_SYNC;
      end
    end
  end

  assign o_frame_load = load_r;
  assign o_frame_force = force_r;
  assign o_frame_seq = seq_r;
  assign o_frame_symbol = announce_r;
  assign o_frame_lock = (state_r == LOCK);
  assign o_frame_valid = (state_r == LOCK) || forced_r;
  assign o_frame_tracked = (state_r != SEARCH) || forced_r;

  // stage d: frame bits
  logic       d_valid_r;
  zk_symbol_t d_index_r;
  logic       d_bit_r;
  logic       d_erased_r;
  logic       d_tracked_r;
  logic       d_timed_r;
  logic       d_enter_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      d_index_r   <= index_nxt;
      d_bit_r     <= b_symbol_r.bit_value && !b_symbol_r.erased;
      d_erased_r  <= b_symbol_r.erased;
      d_tracked_r <= forced_r || (state_nxt != SEARCH);
      d_timed_r   <= forced_r || (state_nxt == LOCK);
      d_enter_r   <= enter_nxt;
    end
  end

  logic            [TMCC_BITS-1:0] bits_r;
  logic                            complete_r;
  logic                            complete_nxt;
  logic                            readable_r;
  logic                            readable_nxt;
  zk_tmcc_erased_t                 field_erased_r;
  logic                            parse_r;
  logic                            boundary_r;
  logic                            raw_r;

  function automatic logic in_range(input zk_symbol_t index, input zk_symbol_t first,
                                    input zk_symbol_t last);
    return (index >= first) && (index <= last);
  endfunction

  always_comb begin
    complete_nxt = complete_r;
    if (d_index_r == '0) begin
      complete_nxt = d_tracked_r;
    end else if (!d_tracked_r) begin
      complete_nxt = 1'b0;
    end
  end

  // the fields follow the segment type, so the frame of the first match can be read
  always_comb begin
    readable_nxt = readable_r;
    if ((d_index_r == INDEX_SYNC) || d_enter_r) begin
      readable_nxt = d_tracked_r;
    end else if (!d_tracked_r) begin
      readable_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      bits_r         <= '0;
      complete_r     <= 1'b0;
      readable_r     <= 1'b0;
      field_erased_r <= '0;
      parse_r        <= 1'b0;
      boundary_r     <= 1'b0;
      raw_r          <= 1'b0;
    end else begin
      parse_r    <= d_valid_r && d_tracked_r && readable_nxt && (d_index_r == INDEX_PARSE);
      boundary_r <= d_valid_r && d_timed_r && (d_index_r == INDEX_LAST);
      raw_r      <= d_valid_r && d_timed_r && complete_nxt && (d_index_r == INDEX_LAST);
      if (d_valid_r) begin
        complete_r <= complete_nxt;
        readable_r <= readable_nxt;
        if (d_tracked_r) begin
          for (int index = 0; index < TMCC_BITS; index++) begin
            if (d_index_r == zk_symbol_t'(index)) begin
              bits_r[index] <= (index != 0) && d_bit_r;
            end
          end
        end
        if ((d_index_r == '0) || d_enter_r) begin
          field_erased_r <= '0;
        end else begin
          if (d_erased_r && in_range(
                  d_index_r, zk_symbol_t'(B_SYSTEM), zk_symbol_t'(B_COUNTDOWN - 1)
              )) begin
            field_erased_r.system <= 1'b1;
          end
          if (d_erased_r && in_range(
                  d_index_r, zk_symbol_t'(B_COUNTDOWN), zk_symbol_t'(B_ALARM - 1)
              )) begin
            field_erased_r.countdown <= 1'b1;
          end
          if (d_erased_r && in_range(d_index_r, zk_symbol_t'(B_ALARM), zk_symbol_t'(B_ALARM))) begin
            field_erased_r.alarm <= 1'b1;
          end
          if (d_erased_r && in_range(
                  d_index_r, zk_symbol_t'(B_CURRENT), zk_symbol_t'(B_NEXT - 1)
              )) begin
            field_erased_r.current <= 1'b1;
          end
          if (d_erased_r && in_range(
                  d_index_r, zk_symbol_t'(B_NEXT), zk_symbol_t'(B_NEXT + SET_BITS - 1)
              )) begin
            field_erased_r.next <= 1'b1;
          end
        end
      end
    end
  end

  assign o_bits = bits_r;
  assign o_erased = field_erased_r;
  assign o_parse = parse_r;
  assign o_boundary = boundary_r;
  assign o_raw_valid = raw_r;

  // a lost GI lock resets the search with no symbol coming, so it counts as work
  assign o_busy = a_valid_r || b_valid_r || d_valid_r || load_r || force_r || parse_r
      || boundary_r || raw_r || (!i_gi_lock && !forced_r && (state_r != SEARCH || failures_r != '0));

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!rst_n) index_r <= INDEX_LAST || forced_r);
  assert property (@(posedge i_clk) disable iff (!rst_n) o_frame_load |-> !o_frame_force);
  assert property (@(posedge i_clk) disable iff (!rst_n) o_parse |-> !o_boundary);
  // symbols arrive at least five clocks apart
  assert property (@(posedge i_clk) disable iff (!rst_n) i_symbol_valid |=> !i_symbol_valid);
`endif

endmodule
