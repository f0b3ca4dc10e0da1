module zk_regs
  import zk_build_pkg::*;
  import zk_pkg::*;
  import zk_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,

    // apb4 completer
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [APB_STRB_W-1:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,
    output logic                  o_irq,

    // datapath reset
    output logic o_dp_rst_n,

    // table bus
    output zk_tbus_req_t o_tbus_req,
    input  zk_tbus_rsp_t i_tbus_rsp,

    // forced parameters and tuning
    output zk_force_t  o_force,
    output logic       o_commit,
    output zk_tuning_t o_tuning,

    // slot-map banks
    output zk_slot_bank_t o_slot_bank,
    input  logic          i_slot_switch,
    input  logic          i_slot_switch_bank,

    // unit status
    input zk_lock_t                                 i_lock,
    input zk_mode_e                                 i_sync_mode,
    input zk_gi_e                                   i_sync_gi,
    input logic signed      [FREQ_W-1:0]            i_cfo,
    input logic signed      [FREQ_W-1:0]            i_sfo,
    input logic             [LAYERS-1:0][MER_W-1:0] i_mer,
    input zk_events_t                               i_events,
    input zk_layer_events_t                         i_layer_events,

    // tmcc and ac readback
    input zk_tmcc_info_t                  i_tmcc_info,
    input logic                           i_tmcc_frame_valid,
    input logic          [ TMCC_BITS-1:0] i_tmcc_frame,
    input logic                           i_ac_valid,
    input zk_symbol_t                     i_ac_symbol,
    input logic          [AC_COUNT_W-1:0] i_ac_count,
    input logic          [   AC_BITS-1:0] i_ac_bits
);

  localparam int COUNTERS = LAYERS * COUNT_KINDS;
  localparam int AC_CAPTURE_W = AC_COUNT_W + SYMBOL_W + AC_BITS;

  // apb transfer state
  logic                                           busy_r;
  logic                                           pready_r;
  logic                                           pslverr_r;
  logic          [   APB_DATA_W-1:0]              prdata_r;
  logic          [   APB_ADDR_W-1:0]              addr_r;
  logic                                           table_access_r;
  logic          [              3:0]              table_id_r;
  logic                                           setup;
  logic                                           done;
  logic                                           write_done;
  logic          [   APB_ADDR_W-1:0]              address;

  // register state
  logic                                           dp_reset_r;
  logic                                           dp_rst_n_r;
  logic          [     IRQ_BITS-1:0]              irq_status_r;
  logic          [     IRQ_BITS-1:0]              irq_enable_r;
  logic                                           irq_r;
  zk_force_t                                      shadow_r;
  zk_force_t                                      force_r;
  logic                                           commit_r;
  logic                                           commit_held_r;
  zk_tuning_t                                     tuning_r;
  zk_slot_bank_t                                  slot_r;
  zk_lock_t                                       lock_prev_r;
  logic          [TABLE_INDEX_W-1:0]              table_index_r     [TABLES];
  zk_tbus_req_t                                   tbus_req_r;

  // read decode
  logic                                           decode_hit;
  logic          [   APB_DATA_W-1:0]              decode_word;
  logic                                           decode_table_data;
  logic          [              3:0]              decode_table_id;
  logic                                           strobe_full;

  // counters and capture buffers
  logic          [     COUNTERS-1:0]              count_increment;
  logic          [     COUNTERS-1:0]              count_clear;
  logic          [     COUNTERS-1:0][COUNT_W-1:0] count;
  logic                                           tmcc_captured;
  logic                                           tmcc_valid;
  logic                                           tmcc_missed;
  logic          [    TMCC_BITS-1:0]              tmcc_data;
  logic                                           ac_captured;
  logic                                           ac_valid;
  logic                                           ac_missed;
  logic          [ AC_CAPTURE_W-1:0]              ac_data;
  logic          [      AC_BITS-1:0]              ac_bits;
  zk_symbol_t                                     ac_symbol;
  logic          [   AC_COUNT_W-1:0]              ac_count;

  // write side
  logic          [   APB_DATA_W-1:0]              wdata_mask;
  logic          [   APB_DATA_W-1:0]              wdata_set;
  logic                                           dp_reset_nxt;
  logic                                           commit_nxt;
  logic          [     IRQ_BITS-1:0]              irq_event;
  logic          [     IRQ_BITS-1:0]              irq_status_nxt;
  logic          [     IRQ_BITS-1:0]              irq_enable_nxt;
  zk_force_t                                      shadow_nxt;
  zk_tuning_t                                     tuning_nxt;
  zk_slot_bank_t                                  slot_nxt;
  logic                                           dp_run;
  logic          [              3:0]              force_layer_write;
  logic                                           count_write;
  logic                                           lock_lost;
  logic                                           frame_lock_gained;

  // the APB front end, table-bus request and the registers written over APB run
  // during a transfer, a table-bus wait and a slot-map switch only
  logic apb_clk;

  zk_idle_cg u_apb_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(1'b1),
      .i_test_mode(i_test_mode),
      .i_activity(i_apb_psel || busy_r || tbus_req_r.valid || i_slot_switch),
      .o_clk     (apb_clk)
  );

  assign address = {i_apb_paddr[APB_ADDR_W-1:2], 2'b00};
  assign setup = i_apb_psel && !busy_r;
  assign o_apb_pready = pready_r && i_rst_n;
  assign done = i_apb_psel && i_apb_penable && o_apb_pready;
  assign write_done = done && i_apb_pwrite && !pslverr_r && !table_access_r;
  assign strobe_full = &i_apb_pstrb;

  function automatic logic write_to(input logic [APB_ADDR_W-1:0] target);
    return write_done && (addr_r == target);
  endfunction

  // word images of the register arrays
  logic [3:0][APB_DATA_W-1:0] force_layer_words;
  logic [3:0][APB_DATA_W-1:0] mer_words;
  logic [3:0][APB_DATA_W-1:0] current_words;
  logic [3:0][APB_DATA_W-1:0] next_words;
  logic [15:0][APB_DATA_W-1:0] count_words;
  logic [8*APB_DATA_W-1:0] tmcc_words;
  logic [16*APB_DATA_W-1:0] ac_words;

  always_comb begin
    force_layer_words = '0;
    mer_words = '0;
    current_words = '0;
    next_words = '0;
    count_words = '0;
    for (int layer = 0; layer < LAYERS_MAX; layer++) begin
      force_layer_words[layer] = layer_word(shadow_r.params.layer[layer]);
      current_words[layer] = layer_word(i_tmcc_info.current.layer[layer]);
      next_words[layer] = layer_word(i_tmcc_info.next.layer[layer]);
    end
    for (int layer = 0; layer < LAYERS; layer++) begin
      mer_words[layer] = APB_DATA_W'(i_mer[layer]);
    end
    for (int counter = 0; counter < COUNTERS; counter++) begin
      count_words[counter] = count[counter];
    end
  end

  assign tmcc_words = (8 * APB_DATA_W)'(tmcc_data);
  assign ac_words   = (16 * APB_DATA_W)'(ac_bits);

  // read mux and address decode
  always_comb begin
    decode_hit = 1'b1;
    decode_word = '0;
    decode_table_data = 1'b0;
    decode_table_id = address[7:4];

    case (address)
      ADDR_ID: begin
        decode_word[31:16] = BLOCK_ID;
        decode_word[15:8] = BLOCK_VERSION;
        decode_word[7:4] = 4'(LAYERS);
        decode_word[0] = SMALL_BUILD;
      end
      ADDR_CTRL: decode_word[CTRL_DP_RESET] = dp_reset_r;
      ADDR_STATUS: begin
        decode_word[3:0] = {i_lock.frame, i_lock.sp, i_lock.offset, i_lock.gi};
        decode_word[5:4] = i_sync_mode;
        decode_word[7:6] = i_sync_gi;
        decode_word[8]   = dp_rst_n_r;
      end
      ADDR_IRQ_STATUS: decode_word[IRQ_BITS-1:0] = irq_status_r;
      ADDR_IRQ_ENABLE: decode_word[IRQ_BITS-1:0] = irq_enable_r;
      ADDR_SLOT_BANK: begin
        decode_word[SLOT_ACTIVE]   = slot_r.active;
        decode_word[SLOT_READY_0]  = slot_r.ready[0];
        decode_word[SLOT_SOURCE_0] = slot_r.source[0];
        decode_word[SLOT_READY_1]  = slot_r.ready[1];
        decode_word[SLOT_SOURCE_1] = slot_r.source[1];
      end
      ADDR_FORCE_CTRL: begin
        decode_word[FORCE_MODE_EN] = shadow_r.mode_en;
        decode_word[FORCE_GI_EN] = shadow_r.gi_en;
        decode_word[FORCE_FRAME_EN] = shadow_r.frame_en;
        decode_word[FORCE_PARAMS_EN] = shadow_r.params_en;
        decode_word[FORCE_MODE_LSB+:2] = shadow_r.mode;
        decode_word[FORCE_GI_LSB+:2] = shadow_r.gi;
        decode_word[FORCE_FRAME_SYMBOL_LSB+:SYMBOL_W] = shadow_r.frame_symbol;
        decode_word[FORCE_PARTIAL_FLAG] = shadow_r.params.partial;
        decode_word[FORCE_PARTIAL_RX] = shadow_r.params.partial_rx;
      end
      ADDR_IMPULSE_THRESHOLD: decode_word[7:0] = tuning_r.impulse_threshold;
      ADDR_SYNC_TOLERANCE: decode_word[3:0] = tuning_r.sync_tolerance;
      ADDR_LOCK_HYSTERESIS: begin
        decode_word[3:0]   = tuning_r.lock_hysteresis.gi;
        decode_word[7:4]   = tuning_r.lock_hysteresis.offset;
        decode_word[11:8]  = tuning_r.lock_hysteresis.sp;
        decode_word[15:12] = tuning_r.lock_hysteresis.frame;
      end
      ADDR_PATH_THRESHOLD: decode_word[15:0] = tuning_r.path_threshold;
      ADDR_TS_START_DELAY: decode_word[7:0] = tuning_r.ts_start_delay;
      ADDR_CFO: decode_word = unsigned'(APB_DATA_W'(i_cfo));
      ADDR_SFO: decode_word = unsigned'(APB_DATA_W'(i_sfo));
      ADDR_TMCC_INFO: begin
        decode_word[3:0] = i_tmcc_info.countdown;
        decode_word[4] = i_tmcc_info.alarm;
        decode_word[5] = i_tmcc_info.current.partial;
        decode_word[6] = i_tmcc_info.next.partial;
        decode_word[9:8] = i_tmcc_info.system;
        decode_word[15:12] = i_tmcc_info.epoch;
      end
      ADDR_TMCC_RAW_STATUS: begin
        decode_word[CAPTURE_VALID]  = tmcc_valid;
        decode_word[CAPTURE_MISSED] = tmcc_missed;
      end
      ADDR_AC_STATUS: begin
        decode_word[CAPTURE_VALID] = ac_valid;
        decode_word[CAPTURE_MISSED] = ac_missed;
        decode_word[15:8] = ac_symbol;
        decode_word[16+:AC_COUNT_W] = ac_count;
      end
      default: decode_hit = 1'b0;
    endcase

    // register arrays, one word per layer or per buffer word
    if (address[APB_ADDR_W-1:4] == ADDR_FORCE_LAYER_A[APB_ADDR_W-1:4] && address[3:2] != 2'd3) begin
      decode_hit  = 1'b1;
      decode_word = force_layer_words[address[3:2]];
    end
    if (address[APB_ADDR_W-1:4] == ADDR_MER_A[APB_ADDR_W-1:4] && address[3:2] != 2'd3) begin
      decode_hit  = 1'b1;
      decode_word = mer_words[address[3:2]];
    end
    if (address[APB_ADDR_W-1:4] == ADDR_TMCC_CURRENT_A[APB_ADDR_W-1:4] && address[3:2] != 2'd3)
    begin
      decode_hit  = 1'b1;
      decode_word = current_words[address[3:2]];
    end
    if (address[APB_ADDR_W-1:4] == ADDR_TMCC_NEXT_A[APB_ADDR_W-1:4] && address[3:2] != 2'd3) begin
      decode_hit  = 1'b1;
      decode_word = next_words[address[3:2]];
    end
    if (address[APB_ADDR_W-1:6] == ADDR_COUNT_BASE[APB_ADDR_W-1:6] && address[5:4] != 2'd3) begin
      decode_hit  = 1'b1;
      decode_word = count_words[address[5:2]];
    end
    if (address[APB_ADDR_W-1:5] == ADDR_TMCC_RAW_0[APB_ADDR_W-1:5]
        && {1'b0, address[4:2]} < TMCC_RAW_WORD_COUNT) begin
      decode_hit  = 1'b1;
      decode_word = tmcc_words[{address[4:2], 5'd0}+:APB_DATA_W];
    end
    if (address[APB_ADDR_W-1:6] == ADDR_AC_BITS_0[APB_ADDR_W-1:6] && address[5:2] < AC_WORD_COUNT)
    begin
      decode_hit  = 1'b1;
      decode_word = ac_words[{address[5:2], 5'd0}+:APB_DATA_W];
    end

    // table windows
    if (address[APB_ADDR_W-1:8] == ADDR_TABLE_BASE[APB_ADDR_W-1:8] && address[7:4] < TABLE_COUNT
        && !address[3]) begin
      decode_hit = 1'b1;
      if (address[3:2] == TABLE_WORD_DATA) begin
        decode_table_data = 1'b1;
      end else begin
        decode_word[TABLE_INDEX_W-1:0] = table_index_r[address[7:4]];
      end
    end
  end

  // apb front end
  always_ff @(posedge apb_clk) begin
    if (!i_rst_n) begin
      busy_r         <= 1'b0;
      pready_r       <= 1'b0;
      pslverr_r      <= 1'b0;
      prdata_r       <= '0;
      addr_r         <= '0;
      table_access_r <= 1'b0;
      table_id_r     <= '0;
    end else if (setup) begin
      busy_r         <= 1'b1;
      addr_r         <= address;
      table_access_r <= decode_table_data;
      table_id_r     <= decode_table_id;
      if (!decode_hit) begin
        pready_r  <= 1'b1;
        pslverr_r <= 1'b1;
        prdata_r  <= '0;
      end else if (decode_table_data) begin
        // a table write needs every byte lane because the owners have no write mask
        pready_r  <= i_apb_pwrite && !strobe_full;
        pslverr_r <= i_apb_pwrite && !strobe_full;
        prdata_r  <= '0;
      end else begin
        pready_r  <= 1'b1;
        pslverr_r <= 1'b0;
        if (!i_apb_pwrite) begin
          prdata_r <= decode_word;
        end
      end
    end else if (done) begin
      busy_r         <= 1'b0;
      pready_r       <= 1'b0;
      pslverr_r      <= 1'b0;
      table_access_r <= 1'b0;
    end else if (tbus_req_r.valid && i_tbus_rsp.ack) begin
      pready_r  <= 1'b1;
      pslverr_r <= i_tbus_rsp.err;
      prdata_r  <= (tbus_req_r.write || i_tbus_rsp.err) ? '0 : i_tbus_rsp.rdata;
    end
  end

  assign o_apb_prdata  = prdata_r;
  assign o_apb_pslverr = pslverr_r;

  // table bus request, held until the owner answers
  always_ff @(posedge apb_clk) begin
    if (!i_rst_n) begin
      tbus_req_r <= '0;
    end else if (setup && decode_hit && decode_table_data && (!i_apb_pwrite || strobe_full)) begin
      tbus_req_r.valid    <= 1'b1;
      tbus_req_r.write    <= i_apb_pwrite;
      tbus_req_r.table_id <= zk_table_e'(decode_table_id);
      tbus_req_r.index    <= table_index_r[decode_table_id];
      tbus_req_r.wdata    <= i_apb_pwrite ? i_apb_pwdata : '0;
    end else if (tbus_req_r.valid && i_tbus_rsp.ack) begin
      tbus_req_r.valid <= 1'b0;
    end
  end

  assign o_tbus_req = tbus_req_r;

  // table indices step after every data access
  always_ff @(posedge apb_clk) begin
    if (!i_rst_n) begin
      for (int table_index = 0; table_index < TABLES; table_index++) begin
        table_index_r[table_index] <= '0;
      end
    end else if (done && table_access_r) begin
      table_index_r[table_id_r] <= table_index_r[table_id_r] + 1'b1;
    end else if (write_done && addr_r[APB_ADDR_W-1:8] == ADDR_TABLE_BASE[APB_ADDR_W-1:8]) begin
      table_index_r[addr_r[7:4]] <= (table_index_r[addr_r[7:4]] & ~wdata_mask[TABLE_INDEX_W-1:0])
          | wdata_set[TABLE_INDEX_W-1:0];
    end
  end

  // write data with byte lanes applied
  assign wdata_mask = strobe_mask(i_apb_pstrb);
  assign wdata_set  = i_apb_pwdata & wdata_mask;

  // control and commit
  always_comb begin
    dp_reset_nxt = dp_reset_r;
    commit_nxt   = 1'b0;
    if (write_to(ADDR_CTRL) && i_apb_pstrb[0]) begin
      dp_reset_nxt = i_apb_pwdata[CTRL_DP_RESET];
      commit_nxt   = i_apb_pwdata[CTRL_COMMIT];
    end
  end

  // zk_tmcc is held in reset with the datapath, so a commit written under DP_RESET is
  // kept and its pulse given in the first cycle the datapath runs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dp_reset_r    <= 1'b1;
      dp_rst_n_r    <= 1'b0;
      commit_r      <= 1'b0;
      commit_held_r <= 1'b0;
    end else begin
      dp_reset_r    <= dp_reset_nxt;
      dp_rst_n_r    <= !dp_reset_nxt;
      commit_r      <= (commit_nxt || commit_held_r) && !dp_reset_nxt;
      commit_held_r <= (commit_nxt || commit_held_r) && dp_reset_nxt;
    end
  end

  assign o_dp_rst_n = dp_rst_n_r;
  assign o_commit = commit_r;
  assign dp_run = dp_rst_n_r;

  // shadow force registers
  assign force_layer_write = (write_done && addr_r[APB_ADDR_W-1:4] == ADDR_FORCE_LAYER_A[APB_ADDR_W-1:4])
      ? 4'b0001 << addr_r[3:2] : 4'b0000;

  always_comb begin
    logic [APB_DATA_W-1:0] merged;
    shadow_nxt = shadow_r;
    merged = '0;
    if (write_to(ADDR_FORCE_CTRL)) begin
      merged = strobe_merge(decode_force_ctrl(shadow_r), i_apb_pwdata, i_apb_pstrb);
      shadow_nxt.mode_en = merged[FORCE_MODE_EN];
      shadow_nxt.gi_en = merged[FORCE_GI_EN];
      shadow_nxt.frame_en = merged[FORCE_FRAME_EN];
      shadow_nxt.params_en = merged[FORCE_PARAMS_EN];
      shadow_nxt.mode = zk_mode_e'(merged[FORCE_MODE_LSB+:2]);
      shadow_nxt.gi = zk_gi_e'(merged[FORCE_GI_LSB+:2]);
      shadow_nxt.frame_symbol = merged[FORCE_FRAME_SYMBOL_LSB+:SYMBOL_W];
      shadow_nxt.params.partial = merged[FORCE_PARTIAL_FLAG];
      shadow_nxt.params.partial_rx = merged[FORCE_PARTIAL_RX];
    end
    for (int layer = 0; layer < LAYERS_MAX; layer++) begin
      if (force_layer_write[layer]) begin
        merged = strobe_merge(layer_word(shadow_r.params.layer[layer]), i_apb_pwdata, i_apb_pstrb);
        shadow_nxt.params.layer[layer] = word_layer(merged);
      end
    end
  end

  function automatic logic [APB_DATA_W-1:0] decode_force_ctrl(input zk_force_t force_set);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    word[FORCE_MODE_EN] = force_set.mode_en;
    word[FORCE_GI_EN] = force_set.gi_en;
    word[FORCE_FRAME_EN] = force_set.frame_en;
    word[FORCE_PARAMS_EN] = force_set.params_en;
    word[FORCE_MODE_LSB+:2] = force_set.mode;
    word[FORCE_GI_LSB+:2] = force_set.gi;
    word[FORCE_FRAME_SYMBOL_LSB+:SYMBOL_W] = force_set.frame_symbol;
    word[FORCE_PARTIAL_FLAG] = force_set.params.partial;
    word[FORCE_PARTIAL_RX] = force_set.params.partial_rx;
    return word;
  endfunction

  always_ff @(posedge apb_clk) begin
    if (!i_rst_n) begin
      shadow_r <= '0;
      force_r  <= '0;
    end else begin
      if (write_done) begin
        shadow_r <= shadow_nxt;
      end
      if (commit_nxt) begin
        force_r <= shadow_r;
      end
    end
  end

  assign o_force = force_r;

  // tuning registers
  function automatic logic [15:0] lane_write(input logic [15:0] old_value);
    return (old_value & ~wdata_mask[15:0]) | wdata_set[15:0];
  endfunction

  always_comb begin
    tuning_nxt = tuning_r;
    if (write_to(ADDR_IMPULSE_THRESHOLD)) begin
      tuning_nxt.impulse_threshold = i_apb_pstrb[0] ? i_apb_pwdata[7:0] : tuning_r.impulse_threshold;
    end
    if (write_to(ADDR_SYNC_TOLERANCE)) begin
      tuning_nxt.sync_tolerance = i_apb_pstrb[0] ? i_apb_pwdata[3:0] : tuning_r.sync_tolerance;
    end
    if (write_to(ADDR_LOCK_HYSTERESIS)) begin
      tuning_nxt.lock_hysteresis = lane_write(tuning_r.lock_hysteresis);
    end
    if (write_to(ADDR_PATH_THRESHOLD)) begin
      tuning_nxt.path_threshold = lane_write(tuning_r.path_threshold);
    end
    if (write_to(ADDR_TS_START_DELAY)) begin
      tuning_nxt.ts_start_delay = i_apb_pstrb[0] ? i_apb_pwdata[7:0] : tuning_r.ts_start_delay;
    end
  end

  always_ff @(posedge apb_clk) begin
    if (!i_rst_n) begin
      tuning_r.impulse_threshold <= IMPULSE_THRESHOLD_RESET;
      tuning_r.sync_tolerance    <= SYNC_TOLERANCE_RESET;
      tuning_r.lock_hysteresis   <= {4{LOCK_HYSTERESIS_RESET}};
      tuning_r.path_threshold    <= PATH_THRESHOLD_RESET;
      tuning_r.ts_start_delay    <= TS_START_DELAY_RESET;
    end else if (write_done) begin
      tuning_r <= tuning_nxt;
    end
  end

  assign o_tuning = tuning_r;

  // slot-map bank state, reset by i_rst_n only
  always_comb begin
    logic [APB_DATA_W-1:0] merged;
    slot_nxt = slot_r;
    merged   = '0;
    if (write_to(ADDR_SLOT_BANK)) begin
      merged = strobe_merge(
        {
          22'd0,
          slot_r.source[1],
          slot_r.ready[1],
          2'd0,
          slot_r.source[0],
          slot_r.ready[0],
          3'd0,
          slot_r.active
        },
        i_apb_pwdata,
        i_apb_pstrb
      );
      slot_nxt.source[0] = zk_switch_src_e'(merged[SLOT_SOURCE_0]);
      slot_nxt.source[1] = zk_switch_src_e'(merged[SLOT_SOURCE_1]);
      // a ready mark is taken only for a bank that is inactive and not being switched to
      if (!i_slot_switch && slot_r.active) begin
        slot_nxt.ready[0] = merged[SLOT_READY_0];
      end
      if (!i_slot_switch && !slot_r.active) begin
        slot_nxt.ready[1] = merged[SLOT_READY_1];
      end
    end
    if (i_slot_switch) begin
      slot_nxt.active = i_slot_switch_bank;
      slot_nxt.ready[i_slot_switch_bank] = 1'b0;
    end
  end

  always_ff @(posedge apb_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else if (write_to(ADDR_SLOT_BANK) || i_slot_switch) begin
      slot_r <= slot_nxt;
    end
  end

  assign o_slot_bank = slot_r;

  // lock edges, ignored while the datapath is held in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_prev_r <= '0;
    end else begin
      lock_prev_r <= dp_run ? i_lock : '0;
    end
  end

  assign lock_lost = dp_run && |(lock_prev_r & ~i_lock);
  assign frame_lock_gained = dp_run && i_lock.frame && !lock_prev_r.frame;

  // interrupt status
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_FRAME_LOCK] = frame_lock_gained;
    irq_event[IRQ_LOCK_LOST] = lock_lost;
    irq_event[IRQ_PARAM_SWITCH] = i_events.param_switch;
    irq_event[IRQ_PARAM_MISMATCH] = i_events.param_mismatch;
    irq_event[IRQ_SYMBOL_OVERRUN] = i_events.symbol_overrun;
    irq_event[IRQ_TMCC_FRAME] = tmcc_captured;
    irq_event[IRQ_AC_CAPTURE] = ac_captured;
    irq_event[IRQ_TS_DROP] = |i_layer_events.ts_dropped;
    irq_event[IRQ_CFG_TMCC_CODE] = i_events.cfg_tmcc_code;
    irq_event[IRQ_CFG_TDI_REGION] = i_events.cfg_tdi_region;
    irq_event[IRQ_CFG_SLOT_BANK] = i_events.cfg_slot_bank;
    irq_event[IRQ_SLOT_SWITCH] = i_slot_switch;
  end

  // an event that meets its own clear stays set
  always_comb begin
    irq_status_nxt = irq_status_r;
    irq_enable_nxt = irq_enable_r;
    if (write_to(ADDR_IRQ_STATUS)) begin
      irq_status_nxt = irq_status_r & ~wdata_set[IRQ_BITS-1:0];
    end
    irq_status_nxt = irq_status_nxt | irq_event;
    if (write_to(ADDR_IRQ_ENABLE)) begin
      irq_enable_nxt = (irq_enable_r & ~wdata_mask[IRQ_BITS-1:0]) | wdata_set[IRQ_BITS-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r        <= |(irq_status_nxt & irq_enable_nxt);
    end
  end

  assign o_irq = irq_r;

  // per-layer counters
  assign count_write = write_done && addr_r[APB_ADDR_W-1:6] == ADDR_COUNT_BASE[APB_ADDR_W-1:6]
      && |i_apb_pstrb;
  assign count_clear = count_write ? {{(COUNTERS - 1) {1'b0}}, 1'b1} << addr_r[5:2] : '0;

  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      count_increment[layer*COUNT_KINDS+int'(COUNT_RS_CORRECTED)] =
          i_layer_events.rs_corrected[layer];
      count_increment[layer*COUNT_KINDS+int'(COUNT_RS_UNCORRECTABLE)] =
          i_layer_events.rs_uncorrectable[layer];
      count_increment[layer*COUNT_KINDS+int'(COUNT_TS_DROPPED)] = i_layer_events.ts_dropped[layer];
      count_increment[layer*COUNT_KINDS+int'(COUNT_TS_LATE)] = i_layer_events.ts_late[layer];
    end
  end

  // the counters and the capture buffers run only on their events and writes
  logic counters_clk;
  logic tmcc_capture_clk;
  logic ac_capture_clk;
  logic tmcc_release;
  logic tmcc_clear_missed;
  logic ac_release;
  logic ac_clear_missed;

  assign tmcc_release = write_to(ADDR_TMCC_RAW_STATUS) && wdata_set[CAPTURE_VALID];
  assign tmcc_clear_missed = write_to(ADDR_TMCC_RAW_STATUS) && wdata_set[CAPTURE_MISSED];
  assign ac_release = write_to(ADDR_AC_STATUS) && wdata_set[CAPTURE_VALID];
  assign ac_clear_missed = write_to(ADDR_AC_STATUS) && wdata_set[CAPTURE_MISSED];

  zk_idle_cg u_counters_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(1'b1),
      .i_test_mode(i_test_mode),
      .i_activity((count_increment != '0) || (count_clear != '0)),
      .o_clk     (counters_clk)
  );

  zk_idle_cg u_tmcc_capture_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(1'b1),
      .i_test_mode(i_test_mode),
      .i_activity(i_tmcc_frame_valid || tmcc_release || tmcc_clear_missed || tmcc_captured),
      .o_clk     (tmcc_capture_clk)
  );

  zk_idle_cg u_ac_capture_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(1'b1),
      .i_test_mode(i_test_mode),
      .i_activity(i_ac_valid || ac_release || ac_clear_missed || ac_captured),
      .o_clk     (ac_capture_clk)
  );

  zk_regs_counters #(
      .COUNTERS(COUNTERS),
      .WIDTH   (COUNT_W)
  ) u_counters (
      .i_clk      (counters_clk),
      .i_rst_n    (i_rst_n),
      .i_increment(count_increment),
      .i_clear    (count_clear),
      .o_count    (count)
  );

  // tmcc frame and ac capture
  zk_regs_capture #(
      .WIDTH(TMCC_BITS)
  ) u_tmcc_capture (
      .i_clk         (tmcc_capture_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_tmcc_frame_valid),
      .i_data        (i_tmcc_frame),
      .i_release     (tmcc_release),
      .i_clear_missed(tmcc_clear_missed),
      .o_captured    (tmcc_captured),
      .o_valid       (tmcc_valid),
      .o_missed      (tmcc_missed),
      .o_data        (tmcc_data)
  );

  zk_regs_capture #(
      .WIDTH(AC_CAPTURE_W)
  ) u_ac_capture (
      .i_clk         (ac_capture_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_ac_valid),
      .i_data        ({i_ac_count, i_ac_symbol, i_ac_bits}),
      .i_release     (ac_release),
      .i_clear_missed(ac_clear_missed),
      .o_captured    (ac_captured),
      .o_valid       (ac_valid),
      .o_missed      (ac_missed),
      .o_data        (ac_data)
  );

  assign {ac_count, ac_symbol, ac_bits} = ac_data;

`ifndef SYNTHESIS
  localparam int TBUS_WAIT_W = $clog2(TBUS_ACK_BOUND + 1);
  localparam logic [TBUS_WAIT_W-1:0] TBUS_WAIT_LIMIT = TBUS_WAIT_W'(TBUS_ACK_BOUND);
  logic [TBUS_WAIT_W-1:0] tbus_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !tbus_req_r.valid || i_tbus_rsp.ack) begin
      tbus_wait_r <= '0;
    end else begin
      tbus_wait_r <= tbus_wait_r + 1'b1;
    end
  end

  // apb protocol
  logic [APB_ADDR_W+APB_DATA_W+APB_STRB_W+3:0] apb_request;
  logic [APB_ADDR_W+APB_DATA_W+APB_STRB_W+3:0] apb_request_r;
  logic apb_request_stable;

  assign apb_request = {i_apb_paddr, i_apb_pwrite, i_apb_pwdata, i_apb_pstrb, i_apb_pprot};
  assign apb_request_stable = apb_request == apb_request_r;

  always_ff @(posedge i_clk) begin
    apb_request_r <= apb_request;
  end

  a_apb_enable_needs_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_penable |-> i_apb_psel);
  a_apb_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apb_psel && !i_apb_penable |=> i_apb_psel && i_apb_penable && apb_request_stable);
  a_apb_hold_while_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apb_psel && i_apb_penable && !o_apb_pready |=> i_apb_psel && i_apb_penable
        && apb_request_stable);
  a_apb_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_apb_pready |-> i_apb_psel && i_apb_penable);
  a_apb_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_apb_pready);

  // table bus
  a_tbus_ack_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tbus_rsp.ack |-> tbus_req_r.valid);
  a_tbus_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tbus_req_r.valid && !i_tbus_rsp.ack |=> tbus_req_r.valid && $stable(
      tbus_req_r
  ));
  a_tbus_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tbus_rsp.ack |=> !tbus_req_r.valid);
  a_tbus_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tbus_wait_r < TBUS_WAIT_LIMIT);

  // interrupt and bank state
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status_r & irq_enable_r));
  a_switch_into_ready_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot_switch |-> slot_r.ready[i_slot_switch_bank] && i_slot_switch_bank != slot_r.active);
  a_active_bank_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !slot_r.ready[slot_r.active]);
  a_commit_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_r |=> !commit_r);
  a_commit_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_r |-> dp_rst_n_r);
  a_commit_held_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_held_r |-> !dp_rst_n_r);
`endif

endmodule
