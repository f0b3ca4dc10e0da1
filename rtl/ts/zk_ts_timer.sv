module zk_ts_timer
  import zk_pkg::*;
#(
    localparam int SLOT_SAMPLES = zk_build_pkg::SLOT_SAMPLES,
    localparam int SLOT_W       = 13,
    localparam int PHASE_W      = $clog2(SLOT_SAMPLES),
    localparam int BACKLOG_W    = 16,
    localparam int SAMPLES_W    = 14,
    localparam int DELAY_W      = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,

    input logic                    i_sample_strobe,
    input logic                    i_frame_start,
    input zk_frame_t               i_frame,
    input zk_epoch_t               i_epoch,
    input logic      [DELAY_W-1:0] i_output_delay,
    input zk_mode_e                i_mode,
    input zk_gi_e                  i_gi,

    input  logic                   i_slot_take,
    output logic                   o_slot_pending,
    output logic                   o_frame_due,
    output zk_frame_t              o_frame,
    output zk_epoch_t              o_epoch,
    output logic      [SLOT_W-1:0] o_slots_per_frame
);

  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(SLOT_SAMPLES - 1);
  localparam logic [DELAY_W-1:0] DELAY_LIMIT = DELAY_W'(SYMBOLS_PER_FRAME);

  logic dp_rst_n;
  assign dp_rst_n = i_rst_n && i_dp_rst_n;

  // slots per multiplex frame
  function automatic logic [SLOT_W-1:0] frame_slots(input zk_mode_e mode, input zk_gi_e gi);
    logic [SLOT_W-1:0] base;
    logic [SLOT_W-1:0] slots;
    case (gi)
      GI_1_4:  base = 13'd1280;
      GI_1_8:  base = 13'd1152;
      GI_1_16: base = 13'd1088;
      GI_1_32: base = 13'd1056;
      default: base = 13'd1056;
    endcase
    case (mode)
      MODE_1:  slots = base;
      MODE_2:  slots = base << 1;
      MODE_3:  slots = base << 2;
      default: slots = base << 2;
    endcase
    return slots;
  endfunction

  // a received frame starts at the first recovered sample at or after its frame start
  logic start_pending_r;
  zk_frame_t start_frame_r;
  zk_epoch_t start_epoch_r;
  logic frame_start;
  zk_frame_t start_frame;
  zk_epoch_t start_epoch;

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      start_pending_r <= 1'b0;
      start_frame_r   <= '0;
      start_epoch_r   <= '0;
    end else if (i_frame_start || (start_pending_r && i_sample_strobe)) begin
      start_pending_r <= !i_sample_strobe;
      start_frame_r   <= start_frame;
      start_epoch_r   <= start_epoch;
    end
  end

  assign frame_start = i_sample_strobe && (i_frame_start || start_pending_r);
  assign start_frame = i_frame_start ? i_frame : start_frame_r;
  assign start_epoch = i_frame_start ? i_epoch : start_epoch_r;

  // samples per symbol, mode code 3 read as mode 3
  logic [1:0] mode_index;
  logic [SAMPLES_W-1:0] fft_points;
  logic [SAMPLES_W-1:0] guard_samples;
  logic [SAMPLES_W-1:0] symbol_samples;

  assign mode_index = (i_mode == MODE_1) ? 2'd0 : (i_mode == MODE_2) ? 2'd1 : 2'd2;
  assign fft_points = SAMPLES_W'(1'b1) << (zk_build_pkg::FFT_LOG2_MIN + int'(mode_index));
  assign guard_samples = fft_points >> (2 + int'(i_gi));
  assign symbol_samples = fft_points + guard_samples;

  // output delay after the received frame boundary
  logic delay_active_r;
  logic delay_active_nxt;
  logic [SAMPLES_W-1:0] delay_sample_r;
  logic [SAMPLES_W-1:0] delay_sample_nxt;
  logic [DELAY_W-1:0] delay_symbol_r;
  logic [DELAY_W-1:0] delay_symbol_nxt;
  logic [SAMPLES_W-1:0] symbol_last_r;
  zk_frame_t delay_frame_r;
  zk_epoch_t delay_epoch_r;
  logic symbol_last_en;
  logic frame_due;

  always_comb begin
    delay_active_nxt = delay_active_r;
    delay_sample_nxt = delay_sample_r;
    delay_symbol_nxt = delay_symbol_r;
    frame_due = 1'b0;
    if (frame_start) begin
      delay_sample_nxt = '0;
      delay_symbol_nxt = '0;
      if (i_output_delay == '0) begin
        frame_due = 1'b1;
        delay_active_nxt = 1'b0;
      end else begin
        delay_active_nxt = 1'b1;
      end
    end else if (i_sample_strobe && delay_active_r) begin
      if (delay_sample_r == symbol_last_r) begin
        delay_sample_nxt = '0;
        delay_symbol_nxt = delay_symbol_r + 1'b1;
        if (delay_symbol_nxt == i_output_delay) begin
          frame_due = 1'b1;
          delay_active_nxt = 1'b0;
        end
      end else begin
        delay_sample_nxt = delay_sample_r + 1'b1;
      end
    end
  end

  assign symbol_last_en = frame_start;

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      delay_active_r <= 1'b0;
      delay_sample_r <= '0;
      delay_symbol_r <= '0;
    end else if (frame_start || (i_sample_strobe && delay_active_r)) begin
      delay_active_r <= delay_active_nxt;
      delay_sample_r <= delay_sample_nxt;
      delay_symbol_r <= delay_symbol_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      symbol_last_r <= '0;
      delay_frame_r <= '0;
      delay_epoch_r <= '0;
    end else if (symbol_last_en) begin
      symbol_last_r <= symbol_samples - 1'b1;
      delay_frame_r <= start_frame;
      delay_epoch_r <= start_epoch;
    end
  end

  // slot grid and the backlog of due slots
  logic running_r;
  logic [PHASE_W-1:0] phase_r;
  logic [PHASE_W-1:0] phase_nxt;
  logic [SLOT_W-1:0] remaining_r;
  logic [SLOT_W-1:0] remaining_nxt;
  logic [SLOT_W-1:0] slots_r;
  logic [BACKLOG_W-1:0] backlog_r;
  logic [BACKLOG_W-1:0] backlog_add;
  logic slot_due;
  logic grid_en;
  logic backlog_en;

  always_comb begin
    phase_nxt = phase_r;
    remaining_nxt = remaining_r;
    slot_due = 1'b0;
    if (i_sample_strobe && running_r && remaining_r != '0) begin
      if (phase_r == LAST_PHASE) begin
        phase_nxt = '0;
        remaining_nxt = remaining_r - 1'b1;
        slot_due = 1'b1;
      end else begin
        phase_nxt = phase_r + 1'b1;
      end
    end
    if (frame_due) begin
      phase_nxt = '0;
      remaining_nxt = frame_slots(i_mode, i_gi) - 1'b1;
    end
  end

  // an early frame start makes the rest of the previous frame due at once
  always_comb begin
    if (frame_due) begin
      backlog_add = BACKLOG_W'(running_r ? remaining_r : '0) + 1'b1;
    end else begin
      backlog_add = BACKLOG_W'(slot_due);
    end
  end

  assign grid_en = frame_due || (i_sample_strobe && remaining_r != '0);
  assign backlog_en = frame_due || slot_due || i_slot_take;

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      running_r <= 1'b0;
      phase_r <= '0;
      remaining_r <= '0;
    end else if (grid_en) begin
      running_r <= 1'b1;
      phase_r <= phase_nxt;
      remaining_r <= remaining_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      slots_r <= '0;
    end else if (frame_due) begin
      slots_r <= frame_slots(i_mode, i_gi);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      backlog_r <= '0;
    end else if (backlog_en) begin
      backlog_r <= backlog_r + backlog_add - BACKLOG_W'(i_slot_take);
    end
  end

  assign o_slot_pending = (backlog_r != '0);
  assign o_frame_due = frame_due;
  assign o_frame = symbol_last_en ? start_frame : delay_frame_r;
  assign o_epoch = symbol_last_en ? start_epoch : delay_epoch_r;
  assign o_slots_per_frame = slots_r;

`ifndef SYNTHESIS
  a_take_pending :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) i_slot_take |-> o_slot_pending);
  logic [BACKLOG_W:0] backlog_sum;
  assign backlog_sum = {1'b0, backlog_r} + {1'b0, backlog_add};
  a_backlog_no_wrap :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) backlog_en |-> !backlog_sum[BACKLOG_W]);
  a_frame_start_spacing :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) i_frame_start |-> !start_pending_r);
  a_delay_in_frame :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      frame_start |-> (i_output_delay < DELAY_LIMIT));
`endif

endmodule
