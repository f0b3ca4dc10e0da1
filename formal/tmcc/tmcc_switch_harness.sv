module tmcc_switch_harness
  import zk_pkg::*;
  import zk_regs_pkg::*;
  import zk_tmcc_pkg::*;
(
    input logic i_clk,

    // free choices
    input logic                            i_dp_rst_n,
    input logic                            i_frame_valid,
    input logic                            i_frame_tracked,
    input logic                            i_parse,
    input logic                            i_boundary,
    input logic            [TMCC_BITS-1:0] i_bits,
    input zk_force_t                       i_force,
    input zk_tmcc_erased_t                 i_erased,
    input logic                            i_commit,
    input zk_tbus_req_t                    i_tbus_req
);

  logic [1:0] step = 2'd0;
  logic rst_n;
  logic dp_rst_n;
  logic unit_rst_n;

  always_ff @(posedge i_clk) begin
    if (step != 2'd3) step <= step + 2'd1;
  end

  assign rst_n = (step >= 2'd2);
  assign dp_rst_n = rst_n && i_dp_rst_n;
  assign unit_rst_n = rst_n && dp_rst_n;

  zk_epoch_t epoch;
  zk_param_set_t sets[2];
  logic [1:0] source;
  logic [LAYERS_MAX-1:0] layer_restart;
  logic [LAYERS_MAX-1:0] layer_switch;
  logic param_switch;
  logic param_mismatch;
  logic cfg_tmcc_code;
  zk_tmcc_info_t info;
  zk_tbus_rsp_t tbus_rsp;

  zk_tmcc_params u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_dp_rst_n      (dp_rst_n),
      .i_frame_valid   (i_frame_valid),
      .i_frame_tracked (i_frame_tracked),
      .i_parse         (i_parse),
      .i_boundary      (i_boundary),
      .i_bits          (i_bits),
      .i_force         (i_force),
      .i_erased        (i_erased),
      .i_commit        (i_commit),
      .o_epoch         (epoch),
      .o_param_sets    (sets),
      .o_switch_source (source),
      .o_layer_restart (layer_restart),
      .o_layer_switch  (layer_switch),
      .o_param_switch  (param_switch),
      .o_param_mismatch(param_mismatch),
      .o_cfg_tmcc_code (cfg_tmcc_code),
      .o_info          (info),
      .i_tbus_req      (i_tbus_req),
      .o_tbus_rsp      (tbus_rsp)
  );

  // The frame logic parses at index 121 and closes the frame at index 203, so a parse is never
  // started twice and no boundary falls inside one.
  logic parsing;
  assign parsing = u_dut.parse_busy_r || u_dut.data_valid_r || u_dut.build_r || u_dut.decide_r;

  always_comb begin
    if (parsing) assume (!i_parse && !i_boundary);
    if (i_parse) assume (!i_boundary);
  end

  // the set each epoch shows, without the receive choice
  function automatic zk_param_set_t in_use(input zk_param_set_t set);
    zk_param_set_t plain;
    plain = set;
    plain.partial_rx = 1'b0;
    return plain;
  endfunction

  // the clock before
  logic past_r;
  zk_epoch_t past_epoch_r;
  zk_param_set_t past_sets_r[2];
  logic [1:0] past_source_r;
  zk_param_set_t past_current_r;
  zk_param_set_t past_next_r;
  logic [3:0] past_countdown_r;
  logic past_boundary_r;
  logic past_at_once_r;
  logic past_countdown_switch_r;
  logic past_commit_held_r;

  always_ff @(posedge i_clk) begin
    past_r <= unit_rst_n;
    past_epoch_r <= epoch;
    past_sets_r[0] <= sets[0];
    past_sets_r[1] <= sets[1];
    past_source_r <= source;
    past_current_r <= info.current;
    past_next_r <= info.next;
    past_countdown_r <= info.countdown;
    past_boundary_r <= i_boundary;
    past_at_once_r <= u_dut.commit_pending_r && !i_frame_valid;
    past_countdown_switch_r <= u_dut.take_countdown;
    past_commit_held_r <= u_dut.take_countdown && u_dut.commit_pending_r;
  end

  // a trusted flywheel at 0 arms the switch for the end of the frame, also when the frame's
  // countdown field is erased or a first reading disagrees
  logic due_r;
  logic due;

  logic [3:0] received;

  assign received = {
    i_bits[B_COUNTDOWN], i_bits[B_COUNTDOWN+1], i_bits[B_COUNTDOWN+2], i_bits[B_COUNTDOWN+3]
  };
  assign due = u_dut.trusted_r && (u_dut.prediction == 4'd0) &&
      (i_erased.countdown || !u_dut.disagree_r || received == 4'd0);

  always_ff @(posedge i_clk) begin
    if (!unit_rst_n || !i_frame_tracked) begin
      due_r <= 1'b0;
    end else if (u_dut.decide_r) begin
      due_r <= due;
    end else if (i_boundary) begin
      due_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (unit_rst_n) begin
      // the units' view is the set of the newest epoch, which is the set in use
      assert (in_use(sets[epoch[0]]) == info.current);

      // a switch from the flywheel is made at the wrap, also with a commit pending
      if (due_r && i_boundary && u_dut.next_known_r && !u_dut.forced_r) begin
        assert (u_dut.take_countdown);
      end
      if (u_dut.take_countdown) assert (i_boundary && info.countdown == 4'd0);
    end

    if (unit_rst_n && past_r) begin
      // the epoch moves by one, and the sets and sources only with it
      assert (epoch == past_epoch_r || epoch == past_epoch_r + 1'b1);
      if (epoch == past_epoch_r) begin
        assert (sets[0] == past_sets_r[0] && sets[1] == past_sets_r[1]);
        assert (source == past_source_r && info.current == past_current_r);
      end

      // the set of the old epoch stays as it was for units still on it
      if (epoch != past_epoch_r) begin
        assert (sets[past_epoch_r[0]] == past_sets_r[past_epoch_r[0]]);
        assert (source[past_epoch_r[0]] == past_source_r[past_epoch_r[0]]);
      end

      // only at a frame boundary, or at once for a commit while no frame timing is known
      if (epoch != past_epoch_r) assert (past_boundary_r || past_at_once_r);
      if (epoch != past_epoch_r && source[epoch[0]] == SWITCH_COUNTDOWN) assert (past_boundary_r);

      // the countdown wraps from 0 to 15 at the boundary, and the flywheel's switch brings the
      // confirmed next set in that clock
      if (past_boundary_r && past_countdown_r == 4'd0) assert (info.countdown == 4'd15);
      if (past_countdown_switch_r) begin
        assert (epoch != past_epoch_r && source[epoch[0]] == SWITCH_COUNTDOWN);
        assert (info.current == past_next_r && info.countdown == 4'd15);
      end

      // a commit that meets the switch waits for the next boundary
      if (past_commit_held_r) assert (u_dut.commit_pending_r);
    end
  end

`ifdef TMCC_FORMAL_REACH
  // the switch at the wrap of a frame whose countdown field was erased, with a commit pending,
  // must be reachable, so this build must fail
  logic erased_r;

  always_ff @(posedge i_clk) begin
    if (u_dut.decide_r) erased_r <= i_erased.countdown;
  end

  always_ff @(posedge i_clk) begin
    if (unit_rst_n) assert (!(u_dut.take_countdown && due_r && erased_r && u_dut.commit_pending_r));
  end
`endif

endmodule
