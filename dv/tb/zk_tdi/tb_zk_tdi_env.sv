module tb_zk_tdi_env
  import zk_pkg::*;
  import zk_tdi_pkg::*;
#(
    parameter string NAME     = "large",
    parameter int    SEGMENTS = zk_build_pkg::SEGMENTS,
    parameter int    LAYERS   = zk_build_pkg::LAYERS,
    parameter int    BANKS    = zk_build_pkg::TDI_BANKS
) (
    input logic i_clk,
    input logic i_selected
);

  localparam int BANK_CELLS = zk_build_pkg::TDI_BANK_CELLS;
  localparam int AGE_MAX = (1 << AGE_W) - 1;
  localparam int SEND_AHEAD = 256;

  // dut
  logic rst_n;
  logic dp_rst_n;
  logic in_valid;
  logic in_ready;
  zk_cell_t in_data;
  zk_tag_t in_tag;
  logic out_valid;
  logic out_ready;
  zk_cell_t out_data;
  zk_btag_t out_tag;
  zk_mode_e drive_mode;
  zk_param_set_t drive_sets[2];
  logic [LAYERS_MAX-1:0] layer_restart;
  zk_tbus_req_t tbus_req;
  zk_tbus_rsp_t tbus_rsp;
  logic [SEGMENTS-1:0] segment_error;
  logic [BANKS-1:0] bank_sleep;
  logic [31:0] access_count;

  zk_tdi #(
      .SEGMENTS(SEGMENTS),
      .LAYERS  (LAYERS),
      .BANKS   (BANKS)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_dp_rst_n     (dp_rst_n),
      .i_test_mode    (1'b0),
      .i_in_valid     (in_valid),
      .o_in_ready     (in_ready),
      .i_in_data      (in_data),
      .i_in_tag       (in_tag),
      .o_out_valid    (out_valid),
      .i_out_ready    (out_ready),
      .o_out_data     (out_data),
      .o_out_tag      (out_tag),
      .i_mode         (drive_mode),
      .i_param_sets   (drive_sets),
      .i_layer_restart(layer_restart),
      .i_tbus_req     (tbus_req),
      .o_tbus_rsp     (tbus_rsp),
      .o_segment_error(segment_error),
      .o_bank_sleep   (bank_sleep),
      .o_access_count (access_count)
  );

  // cell data is a hash of symbol and carrier, so a delayed cell can be recomputed
  function automatic zk_cell_t cell_value(input int symbol, input int carrier);
    logic [31:0] h;
    h = (32'(symbol) * 32'h9E3779B1) ^ (32'(carrier) * 32'h85EBCA6B) ^ 32'h5bd1e995;
    h = h ^ (h >> 15);
    h = h * 32'h2C1B3C6D;
    h = h ^ (h >> 12);
    return zk_cell_t'(h[19:0]);
  endfunction

  function automatic int carriers_of(input zk_mode_e mode);
    return SEG_DATA_CARRIERS_MODE1 << int'(mode);
  endfunction

  function automatic int interleave_of(input zk_mode_e mode, input logic [1:0] code);
    int lengths[3][4] = '{'{0, 4, 8, 16}, '{0, 2, 4, 8}, '{0, 1, 2, 4}};
    return lengths[int'(mode)][code];
  endfunction

  // reference model
  typedef struct {
    bit active;
    int layer;
    int first;
    zk_layer_param_t param;
  } signature_t;

  int table_factor[3][TABLE_STRIDE];
  bit model_configured;
  zk_mode_e model_mode;
  zk_epoch_t model_epoch;
  zk_param_set_t model_set;
  bit seg_pending[SEGMENTS];
  int seg_age[SEGMENTS];
  signature_t seg_sig[SEGMENTS];
  bit seg_err[SEGMENTS];
  int layer_length[3];
  bit [BANKS-1:0] model_sleep;
  longint model_accesses;
  int restarts_seen;
  int seg_restarts[SEGMENTS];
  int loads_seen;

  function automatic signature_t signature(input zk_param_set_t set, input int segment);
    signature_t result;
    int first = 0;
    result.active = 0;
    result.layer  = 3;
    result.first  = 0;
    result.param  = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      int last = first + int'(set.layer[layer].segments);
      if (result.layer == 3 && segment >= first && segment < last) begin
        result.layer  = layer;
        result.first  = first;
        result.param  = set.layer[layer];
        result.active = set.layer[layer].modulation != MOD_NONE && (layer == 0 || !set.partial_rx);
      end
      first = last;
    end
    return result;
  endfunction

  function automatic int factor_sum(input zk_mode_e mode);
    int sum = 0;
    for (int j = 0; j < carriers_of(mode); j++) sum += table_factor[int'(mode)][j];
    return sum;
  endfunction

  function automatic void model_reset();
    model_configured = 0;
    foreach (seg_pending[s]) begin
      seg_pending[s] = 1;
      seg_age[s] = 0;
      seg_sig[s] = signature('0, s);
      seg_err[s] = 0;
    end
    model_sleep = '1;
  endfunction

  function automatic void model_load(input zk_mode_e mode, input zk_param_set_t set,
                                     input zk_epoch_t epoch);
    signature_t next_sig;
    for (int s = 0; s < SEGMENTS; s++) begin
      next_sig = signature(set, s);
      if (!model_configured || mode != model_mode || next_sig != seg_sig[s]) begin
        seg_pending[s] = 1;
        restarts_seen++;
        seg_restarts[s]++;
      end
      seg_sig[s] = next_sig;
    end
    model_configured = 1;
    model_mode = mode;
    model_epoch = epoch;
    model_set = set;
    loads_seen++;
    for (int layer = 0; layer < 3; layer++) begin
      int code = int'(set.layer[layer].interleave);
      layer_length[layer] = interleave_of(mode, 2'(code)) * factor_sum(mode);
    end
    model_sleep = '1;
    for (int s = 0; s < SEGMENTS; s++) begin
      seg_err[s] = seg_sig[s].active && layer_length[seg_sig[s].layer] > REGION_CELLS;
      if (seg_sig[s].active && !seg_err[s] && layer_length[seg_sig[s].layer] != 0) begin
        longint first_cell = longint'(s) * REGION_CELLS;
        longint end_cell = first_cell + layer_length[seg_sig[s].layer];
        for (int b = 0; b < BANKS; b++) begin
          if (first_cell < longint'(b + 1) * BANK_CELLS && end_cell > longint'(b) * BANK_CELLS)
            model_sleep[b] = 0;
        end
      end
    end
  endfunction

  // stimulus and expectations
  typedef struct {
    int symbol;
    int segment;
    int carrier;
    zk_layer_e layer;
    bit frame_start;
    bit symbol_start;
    zk_epoch_t epoch;
    bit valid;
    bit publish;
    zk_mode_e publish_mode;
    zk_param_set_t publish_set;
  } send_t;

  typedef struct {
    bit valid;
    bit check_data;
    zk_cell_t data;
    zk_layer_e layer;
    bit frame_start;
    zk_epoch_t epoch;
    int carrier;
    int delay;
    bit symbol_start;
    bit [BANKS-1:0] sleep;
    bit [SEGMENTS-1:0] seg_error;
  } expect_t;

  send_t send_q[$];
  expect_t expect_q[$];

  int in_valid_percent;
  int out_ready_percent;
  int invalid_per_million;
  int checked_valid;
  int checked_invalid;
  bit carrier_checked[DATA_CARRIERS_MAX];
  longint accepted;
  bit stream_stop;

  // generator state
  int gen_symbol;
  int frame_length;
  int symbol_in_frame;
  zk_mode_e gen_mode;
  zk_param_set_t gen_set;
  zk_epoch_t gen_epoch;
  bit gen_pending_publish;

  function automatic void model_accept(input send_t item, input zk_cell_t data);
    expect_t e;
    int s = item.segment;
    int j;
    int delay;
    bit first;
    bit run;
    if (!model_configured ||
        (item.frame_start && (item.epoch != model_epoch || drive_mode != model_mode))) begin
      model_load(drive_mode, drive_sets[item.epoch[0]], item.epoch);
    end
    j = item.carrier - s * carriers_of(model_mode);
    if (!item.valid && !seg_pending[s]) seg_restarts[s]++;
    first = (j == 0);
    if (first)
      seg_age[s] = seg_pending[s] ? 0 : ((seg_age[s] == AGE_MAX) ? AGE_MAX : seg_age[s] + 1);
    run = seg_sig[s].active && !seg_err[s] && (first || !seg_pending[s]);
    seg_pending[s] = !item.valid || (seg_pending[s] && !first);
    delay = interleave_of(model_mode, seg_sig[s].param.interleave) *
        table_factor[int'(model_mode)][j];
    e.valid = run && seg_age[s] >= delay && (delay != 0 || item.valid);
    e.check_data = e.valid || (delay == 0);
    e.data = (delay == 0) ? data : cell_value(item.symbol - delay, item.carrier);
    e.layer = item.layer;
    e.frame_start = item.frame_start;
    e.epoch = item.epoch;
    e.carrier = item.carrier;
    e.delay = delay;
    e.symbol_start = item.symbol_start;
    e.sleep = model_sleep;
    for (int k = 0; k < SEGMENTS; k++) e.seg_error[k] = seg_err[k];
    expect_q.push_back(e);
    // table read, pointer read unless fresh, pointer write, word read and write
    model_accesses += 1;
    if (run && delay != 0) model_accesses += (seg_age[s] != 0) ? 4 : 3;
  endfunction

  // input driver, valid holds until the transfer
  always @(posedge i_clk) begin
    if (!i_selected) begin
      in_valid <= 1'b0;
    end else if (!rst_n || !dp_rst_n) begin
      model_reset();
      if (!rst_n) foreach (table_factor[m, j]) table_factor[m][j] = 0;
    end else begin
      if (in_valid && in_ready) begin
        model_accept(send_q.pop_front(), in_data);
        accepted++;
      end
      if (!(in_valid && !in_ready)) begin
        if (send_q.size() != 0 && !stream_stop && $urandom_range(
                99, 0
            ) < 32'(in_valid_percent)) begin
          send_t item;
          item = send_q[0];
          in_valid <= 1'b1;
          in_data <= cell_value(item.symbol, item.carrier);
          in_tag <= '{
              symbol_start: item.symbol_start,
              frame_start: item.frame_start,
              frame: FRAME_W'(item.epoch),
              symbol: 8'(item.symbol % SYMBOLS_PER_FRAME),
              carrier: CARRIER_W'(item.carrier),
              segment: SEGMENT_W'(item.segment),
              kind: KIND_DATA,
              layer: item.layer,
              epoch: item.epoch,
              impulse: 1'b0,
              valid: item.valid
          };
          if (item.publish) begin
            drive_mode <= item.publish_mode;
            drive_sets[item.epoch[0]] <= item.publish_set;
          end
        end else begin
          in_valid <= 1'b0;
        end
      end
    end
  end

  // output monitor
  int symbols_checked;
  always @(posedge i_clk) begin
    if (!i_selected) begin
      out_ready <= 1'b0;
    end else begin
      if (!dp_rst_n || !rst_n) begin
        expect_q.delete();
        if (out_valid) $fatal(1, "%s: output valid during reset", NAME);
      end else if (out_valid && out_ready) begin
        expect_t e;
        if (expect_q.size() == 0) $fatal(1, "%s: unexpected output cell", NAME);
        e = expect_q.pop_front();
        if (out_tag.valid !== e.valid)
          $fatal(
              1,
              "%s: carrier %0d delay %0d valid %b expected %b",
              NAME,
              e.carrier,
              e.delay,
              out_tag.valid,
              e.valid
          );
        if (e.check_data && out_data !== e.data)
          $fatal(
              1,
              "%s: carrier %0d delay %0d data %h expected %h",
              NAME,
              e.carrier,
              e.delay,
              out_data,
              e.data
          );
        if (out_tag.layer !== e.layer || out_tag.frame_start !== e.frame_start ||
            out_tag.epoch !== e.epoch)
          $fatal(
              1,
              "%s: carrier %0d layer %0d frame %b epoch %0d, expected %0d %b %0d",
              NAME,
              e.carrier,
              out_tag.layer,
              out_tag.frame_start,
              out_tag.epoch,
              e.layer,
              e.frame_start,
              e.epoch
          );
        if (e.symbol_start) begin
          symbols_checked++;
          if (bank_sleep !== e.sleep)
            $fatal(1, "%s: bank sleep %b expected %b", NAME, bank_sleep, e.sleep);
          if (segment_error !== e.seg_error)
            $fatal(1, "%s: segment error %b expected %b", NAME, segment_error, e.seg_error);
        end
        if (e.valid) begin
          checked_valid++;
          carrier_checked[e.carrier] = 1;
        end else begin
          checked_invalid++;
        end
      end
      out_ready <= $urandom_range(99, 0) < 32'(out_ready_percent);
    end
  end

  // generator
  function automatic zk_param_set_t make_set(input bit partial, input int count_a, input int code_a,
                                             input int count_b, input int code_b, input int count_c,
                                             input int code_c);
    zk_param_set_t set;
    int counts[3] = '{count_a, count_b, count_c};
    int codes[3] = '{code_a, code_b, code_c};
    set.partial = partial;
    set.partial_rx = partial;
    for (int layer = 0; layer < 3; layer++) begin
      // a negative code marks a layer with segments but no modulation
      set.layer[layer].modulation = (codes[layer] < 0 || counts[layer] == 0) ? MOD_NONE : MOD_QPSK;
      set.layer[layer].rate = RATE_1_2;
      set.layer[layer].interleave = (codes[layer] < 0) ? 2'd0 : 2'(codes[layer]);
      set.layer[layer].segments = 4'(counts[layer]);
    end
    return set;
  endfunction

  // the next frame starts with this configuration
  task automatic configure(input zk_mode_e mode, input zk_param_set_t set);
    gen_mode = mode;
    gen_set = set;
    gen_epoch = gen_epoch + 1'b1;
    gen_pending_publish = 1;
    symbol_in_frame = 0;
  endtask

  task automatic wait_room();
    while (send_q.size() > SEND_AHEAD) @(posedge i_clk);
  endtask

  task automatic generate_symbols(input int count);
    for (int n = 0; n < count; n++) begin
      bit first_of_symbol = 1;
      int carriers = carriers_of(gen_mode);
      for (int s = 0; s < SEGMENTS; s++) begin
        signature_t sig = signature(gen_set, s);
        if (!sig.active) continue;
        for (int j = 0; j < carriers; j++) begin
          send_t item;
          item.symbol = gen_symbol;
          item.segment = s;
          item.carrier = s * carriers + j;
          item.layer = zk_layer_e'(sig.layer);
          item.symbol_start = first_of_symbol;
          item.frame_start = first_of_symbol && symbol_in_frame == 0;
          item.epoch = gen_epoch;
          item.valid =
              !(invalid_per_million > 0 && $urandom_range(999999, 0) < 32'(invalid_per_million));
          item.publish = first_of_symbol && gen_pending_publish;
          item.publish_mode = gen_mode;
          item.publish_set = gen_set;
          if (item.publish) gen_pending_publish = 0;
          first_of_symbol = 0;
          wait_room();
          send_q.push_back(item);
        end
      end
      gen_symbol++;
      symbol_in_frame = (symbol_in_frame + 1 == frame_length) ? 0 : symbol_in_frame + 1;
    end
  endtask

  task automatic drain();
    int guard = 0;
    while (send_q.size() != 0 || in_valid || expect_q.size() != 0) begin
      @(posedge i_clk);
      guard++;
      if (guard > 200000) $fatal(1, "%s: drain stuck", NAME);
    end
    repeat (4) @(posedge i_clk);
  endtask

  // table bus
  task automatic tbus_access(input bit write, input int index, input int wdata, output bit err,
                             output int rdata);
    int wait_cycles = 0;
    tbus_req <= '{
        valid: 1'b1,
        write: write,
        table_id: TABLE_TDI_DELAY,
        index: 16'(index),
        wdata: 32'(wdata)
    };
    do begin
      @(posedge i_clk);
      wait_cycles++;
      if (wait_cycles > 10000) $fatal(1, "%s: table bus no ack", NAME);
    end while (!tbus_rsp.ack);
    err   = tbus_rsp.err;
    rdata = int'(tbus_rsp.rdata);
    tbus_req <= '0;
    @(posedge i_clk);
    if (tbus_rsp.ack) $fatal(1, "%s: ack longer than one cycle", NAME);
  endtask

  task automatic table_write(input int mode, input int carrier, input int value,
                             input bit expect_err);
    bit err;
    int rdata;
    tbus_access(1, mode * TABLE_STRIDE + carrier, value, err, rdata);
    if (err !== expect_err)
      $fatal(1, "%s: table write %0d/%0d err %b expected %b", NAME, mode, carrier, err, expect_err);
    if (!err) table_factor[mode][carrier] = value & 32'h7f;
  endtask

  task automatic table_check(input int mode, input int carrier);
    bit err;
    int rdata;
    tbus_access(0, mode * TABLE_STRIDE + carrier, 0, err, rdata);
    if (err || rdata != table_factor[mode][carrier])
      $fatal(
          1,
          "%s: table read %0d/%0d gave %0d err %b expected %0d",
          NAME,
          mode,
          carrier,
          rdata,
          err,
          table_factor[mode][carrier]
      );
  endtask

  // the standard factors, (5 i) mod 96, repeated in modes 2 and 3
  task automatic load_tables(input int scale_percent);
    for (int mode = 0; mode < 3; mode++) begin
      for (int j = 0; j < (SEG_DATA_CARRIERS_MODE1 << mode); j++) begin
        table_write(mode, j, ((5 * j) % 96) * scale_percent / 100, 0);
      end
    end
  endtask

  // checks
  // every carrier whose line filled during the run must have been seen valid
  task automatic require_carriers(input int max_delay);
    int missing = 0;
    int required = 0;
    int longer = 0;
    int carriers = carriers_of(model_mode);
    for (int s = 0; s < SEGMENTS; s++) begin
      if (!seg_sig[s].active || seg_err[s]) continue;
      for (int j = 0; j < carriers; j++) begin
        int delay = interleave_of(
            model_mode, seg_sig[s].param.interleave
        ) * table_factor[int'(model_mode)][j];
        if (delay > max_delay) begin
          longer++;
        end else begin
          required++;
          if (!carrier_checked[s*carriers+j]) missing++;
        end
      end
    end
    if (missing != 0) $fatal(1, "%s: %0d carriers never checked valid", NAME, missing);
    $display("%s: all %0d carriers with delay up to %0d checked valid, %0d longer ones invalid",
             NAME, required, max_delay, longer);
  endtask

  task automatic clear_checked();
    foreach (carrier_checked[c]) carrier_checked[c] = 0;
  endtask

  task automatic check_accesses(input longint base_count, input longint base_model,
                                input longint cells);
    longint counted = longint'(access_count) - base_count;
    longint modelled = model_accesses - base_model;
    if (counted != modelled)
      $fatal(1, "%s: %0d RAM accesses counted, %0d expected", NAME, counted, modelled);
    $display("%s: %0d RAM accesses for %0d cells", NAME, counted, cells);
  endtask

  function automatic int awake_banks();
    int n = 0;
    for (int b = 0; b < BANKS; b++) n += !bank_sleep[b];
    return n;
  endfunction

  // tests
  task automatic reset_all();
    rst_n <= 1'b0;
    dp_rst_n <= 1'b0;
    repeat (4) @(posedge i_clk);
    rst_n <= 1'b1;
    dp_rst_n <= 1'b1;
    @(posedge i_clk);
  endtask

  // one full configuration: every carrier of the sent segments is checked once its line fills
  task automatic full_check(input zk_mode_e mode, input zk_param_set_t set, input int symbols,
                            input int expect_awake, input int max_delay);
    longint base_count;
    longint base_model;
    longint start_cycle;
    longint start_cells;
    real clocks_per_cell;
    drain();
    base_count  = longint'(access_count);
    base_model  = model_accesses;
    start_cycle = cycles;
    start_cells = accepted;
    clear_checked();
    configure(mode, set);
    generate_symbols(symbols);
    drain();
    clocks_per_cell = real'(cycles - start_cycle) / real'(accepted - start_cells);
    $display("%s: %0.3f clocks per cell", NAME, clocks_per_cell);
    // one cell per four clocks when neither side stalls, plus the fill and drain
    if (in_valid_percent == 100 && out_ready_percent == 100 && clocks_per_cell > 4.05)
      $fatal(1, "%s: %0.3f clocks per cell", NAME, clocks_per_cell);
    require_carriers(max_delay);
    check_accesses(base_count, base_model, accepted - start_cells);
    if (expect_awake >= 0 && awake_banks() != expect_awake)
      $fatal(1, "%s: %0d banks awake, expected %0d", NAME, awake_banks(), expect_awake);
  endtask

  string test_name;
  int cycle_limit;
  longint cycles;

  always @(posedge i_clk) begin
    if (i_selected) begin
      cycles++;
      if (cycles > longint'(cycle_limit)) $fatal(1, "%s: watchdog at %0d cycles", NAME, cycles);
    end
  end

  initial begin
    rst_n = 1'b0;
    dp_rst_n = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    tbus_req = '0;
    layer_restart = '0;
    drive_mode = MODE_1;
    drive_sets[0] = '0;
    drive_sets[1] = '0;
    in_valid_percent = 100;
    out_ready_percent = 100;
    invalid_per_million = 0;
    frame_length = SYMBOLS_PER_FRAME;
    gen_epoch = '0;
    gen_symbol = 0;
    cycles = 0;
    model_accesses = 0;
    stream_stop = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 2000000;
    void'($value$plusargs("in_valid=%d", in_valid_percent));
    void'($value$plusargs("out_ready=%d", out_ready_percent));
    model_reset();
    wait (i_selected);
    run_test();
    $display("%s: %0d valid and %0d invalid cells checked, %0d symbols, %0d loads, %0d cycles",
             NAME, checked_valid, checked_invalid, symbols_checked, loads_seen, cycles);
    $display("TEST PASSED");
    $finish;
  end

  task automatic run_test();
    $display("%s: test %s", NAME, test_name);
    case (test_name)
      "full_m1": test_full(MODE_1);
      "full_m2": test_full(MODE_2);
      "full_m3": test_full(MODE_3);
      "mix_m1": test_mix(MODE_1);
      "mix_m2": test_mix(MODE_2);
      "mix_m3": test_mix(MODE_3);
      "all_segments": test_all_segments();
      "restart": test_restart();
      "overflow": test_overflow();
      "table": test_table();
      "dp_reset": test_dp_reset();
      "full_reset": test_full_reset();
      "random": test_random();
      default: $fatal(1, "%s: unknown test '%s'", NAME, test_name);
    endcase
  endtask

  // segment 0 at the longest interleave and the last segment one step shorter
  task automatic test_full(input zk_mode_e mode);
    int last = SEGMENTS - 1;
    int symbols = interleave_of(mode, 2'd3) * 95 + 8;
    int awake;
    reset_all();
    load_tables(100);
    if (SEGMENTS > 1) begin
      // segment 0 fills banks 0 and 1, the last segment's half region sits in one bank
      awake = 3;
      full_check(mode, make_set(0, 1, 3, last - 1, -1, 1, 2), symbols, awake, symbols - 1);
    end else begin
      full_check(mode, make_set(0, 1, 3, 0, 0, 0, 0), symbols, 2, symbols - 1);
    end
  endtask

  // codes 1, 0 and 3 side by side, the shortest interleave fully checked
  task automatic test_mix(input zk_mode_e mode);
    int symbols = interleave_of(mode, 2'd1) * 95 + 6;
    reset_all();
    load_tables(100);
    if (SEGMENTS > 1) begin
      full_check(mode, make_set(0, 1, 1, 2, 0, 2, 3), symbols, -1, symbols - 1);
    end else begin
      full_check(mode, make_set(0, 1, 1, 0, 0, 0, 0), symbols, -1, symbols - 1);
    end
  endtask

  // every segment of the large build streaming
  task automatic test_all_segments();
    reset_all();
    load_tables(100);
    full_check(MODE_1, make_set(0, 1, 1, 6, 0, 6, 3), 40, -1, 39);
    full_check(MODE_3, make_set(0, 4, 1, 4, 0, 5, 2), 12, -1, 11);
  endtask

  task automatic pulse_layer_restart(input int layer);
    drain();
    layer_restart[layer] <= 1'b1;
    @(posedge i_clk);
    layer_restart <= '0;
    for (int s = 0; s < SEGMENTS; s++) begin
      if (seg_sig[s].active && seg_sig[s].layer == layer) begin
        seg_pending[s] = 1;
        seg_restarts[s]++;
      end
    end
    @(posedge i_clk);
  endtask

  function automatic int restarts_of(input int segment);
    return seg_restarts[segment];
  endfunction

  // restarts of one layer leave the others streaming
  task automatic test_restart();
    int a_restarts;
    reset_all();
    load_tables(100);
    frame_length = 24;
    if (SEGMENTS == 1) begin
      configure(MODE_2, make_set(0, 1, 3, 0, 0, 0, 0));
      generate_symbols(48);
      pulse_layer_restart(0);
      generate_symbols(24);
      configure(MODE_2, make_set(0, 1, 1, 0, 0, 0, 0));
      generate_symbols(48);
      drain();
      if (restarts_of(0) != 3) $fatal(1, "%s: segment 0 restarted %0d times", NAME, restarts_of(0));
      return;
    end
    configure(MODE_2, make_set(0, 1, 1, 2, 3, 2, 2));
    generate_symbols(48);
    a_restarts = restarts_of(0);
    pulse_layer_restart(1);
    generate_symbols(24);
    // B from I = 8 to I = 2 while A and C stream
    configure(MODE_2, make_set(0, 1, 1, 2, 1, 2, 2));
    generate_symbols(48);
    pulse_layer_restart(2);
    generate_symbols(24);
    // B shrinks, so C moves down one segment and restarts
    configure(MODE_2, make_set(0, 1, 1, 1, 1, 2, 2));
    generate_symbols(48);
    // partial reception keeps A
    configure(MODE_2, make_set(1, 1, 1, 1, 1, 2, 2));
    generate_symbols(24);
    configure(MODE_2, make_set(0, 1, 1, 1, 3, 2, 2));
    generate_symbols(48);
    drain();
    if (restarts_of(0) != a_restarts)
      $fatal(1, "%s: layer A restarted by another layer's change", NAME);
    if (restarts_of(1) != 6 || restarts_of(3) != 5)
      $fatal(1, "%s: restarts %0d %0d", NAME, restarts_of(1), restarts_of(3));
    // a mode change restarts everything
    configure(MODE_3, make_set(0, 1, 2, 1, 1, 1, 3));
    generate_symbols(30);
    drain();
    if (restarts_of(0) != a_restarts + 1) $fatal(1, "%s: mode change kept layer A", NAME);
    require_carriers(28);
  endtask

  // delays that sum past the region flag their segments and never leave valid
  task automatic test_overflow();
    reset_all();
    load_tables(100);
    frame_length = 20;
    table_write(0, 1, table_factor[0][1] + 1, 0);
    if (SEGMENTS == 1) begin
      configure(MODE_1, make_set(0, 1, 3, 0, 0, 0, 0));
      generate_symbols(20);
      drain();
      if (segment_error !== 1'b1) $fatal(1, "%s: overflow not flagged", NAME);
      if (awake_banks() != 0) $fatal(1, "%s: banks awake for a flagged segment", NAME);
      if (checked_valid != 0) $fatal(1, "%s: valid cells from a flagged segment", NAME);
      configure(MODE_1, make_set(0, 1, 2, 0, 0, 0, 0));
      generate_symbols(40);
      drain();
      if (segment_error !== 1'b0) $fatal(1, "%s: overflow flag stuck", NAME);
      return;
    end
    configure(MODE_1, make_set(0, 1, 3, 1, 2, 1, 0));
    generate_symbols(40);
    drain();
    if (segment_error[2:0] !== 3'b001) $fatal(1, "%s: segment error %b", NAME, segment_error);
    // the table of the running mode cannot be repaired in place
    table_write(0, 1, table_factor[0][1] - 1, 1);
    configure(MODE_2, make_set(0, 1, 3, 1, 2, 1, 0));
    generate_symbols(20);
    drain();
    if (segment_error !== '0) $fatal(1, "%s: segment error %b in mode 2", NAME, segment_error);
    table_write(0, 1, table_factor[0][1] - 1, 0);
    // exactly full region is no overflow
    clear_checked();
    configure(MODE_1, make_set(0, 1, 3, 1, 2, 1, 0));
    generate_symbols(60);
    drain();
    if (segment_error !== '0) $fatal(1, "%s: full region flagged", NAME);
    require_carriers(58);
  endtask

  // table bus against the running datapath
  task automatic table_traffic();
    bit err;
    int rdata;
    for (int n = 0; n < 40; n++) begin
      int j = $urandom_range(95, 0);
      table_write(0, j, 7, 1);
      table_check(0, j);
      j = $urandom_range(191, 0);
      table_write(1, j, $urandom_range(127, 0), 0);
      table_check(1, j);
      j = $urandom_range(383, 0);
      table_write(2, j, $urandom_range(127, 0), 0);
      table_check(2, j);
      repeat ($urandom_range(200, 0)) @(posedge i_clk);
    end
    // indices outside the table
    tbus_access(1, 96, 1, err, rdata);
    if (!err) $fatal(1, "%s: mode 1 carrier 96 accepted", NAME);
    tbus_access(0, 3 * TABLE_STRIDE, 1, err, rdata);
    if (!err) $fatal(1, "%s: mode 4 accepted", NAME);
    tbus_access(0, 16'h8000, 1, err, rdata);
    if (!err) $fatal(1, "%s: high index accepted", NAME);
  endtask

  task automatic test_table();
    int waited = 0;
    bit err;
    int rdata;
    // a request in the first cycle after reset waits for the clear walk
    rst_n <= 1'b0;
    dp_rst_n <= 1'b0;
    repeat (3) @(posedge i_clk);
    rst_n <= 1'b1;
    dp_rst_n <= 1'b1;
    tbus_req <= '{
        valid: 1'b1,
        write: 1'b0,
        table_id: TABLE_TDI_DELAY,
        index: 16'(2 * TABLE_STRIDE + 5),
        wdata: '0
    };
    do begin
      @(posedge i_clk);
      waited++;
      if (waited > 5000) $fatal(1, "%s: no ack after reset", NAME);
    end while (!tbus_rsp.ack);
    if (tbus_rsp.err || tbus_rsp.rdata != 0)
      $fatal(1, "%s: cleared entry read %0d", NAME, tbus_rsp.rdata);
    tbus_req <= '0;
    @(posedge i_clk);
    $display("%s: first request answered after %0d cycles", NAME, waited);
    // other tables are not answered
    tbus_req <= '{valid: 1'b1, write: 1'b0, table_id: TABLE_SLOT_MAP, index: '0, wdata: '0};
    repeat (20) begin
      @(posedge i_clk);
      if (tbus_rsp.ack) $fatal(1, "%s: answered another unit's table", NAME);
    end
    tbus_req <= '0;
    @(posedge i_clk);
    load_tables(100);
    in_valid_percent = 60;
    out_ready_percent = 70;
    frame_length = 30;
    configure(MODE_1, make_set(0, 1, 1, 2, 2, 1, 0));
    fork
      generate_symbols(120);
      begin
        repeat (500) @(posedge i_clk);
        table_traffic();
      end
    join
    drain();
    // the rewritten mode 3 table is used from the next frame
    clear_checked();
    configure(MODE_3, make_set(0, 1, 1, 1, 0, 0, 0));
    generate_symbols(130);
    drain();
    require_carriers(128);
  endtask

  // datapath resets in mid-stream, with the next cell offered in the first cycle after
  task automatic dp_reset_at(input longint cells, input bit stall_output);
    while (accepted < cells) @(posedge i_clk);
    if (stall_output) begin
      out_ready_percent = 0;
      repeat (20) @(posedge i_clk);
    end
    dp_rst_n <= 1'b0;
    repeat ($urandom_range(6, 1)) @(posedge i_clk);
    dp_rst_n <= 1'b1;
    out_ready_percent = 70;
  endtask

  // the stopped stream resumes on a reloaded table, every carrier checked
  task automatic reload_and_stream(input int segs);
    load_tables(100);
    stream_stop = 0;
    clear_checked();
    configure(MODE_3, make_set(0, 1, 2, segs, 1, segs, 3));
    generate_symbols(100);
    drain();
    require_carriers(98);
  endtask

  task automatic test_dp_reset();
    int segs = (SEGMENTS > 1) ? 1 : 0;
    reset_all();
    load_tables(100);
    in_valid_percent = 80;
    out_ready_percent = 70;
    frame_length = 40;
    configure(MODE_3, make_set(0, 1, 2, segs, 1, segs, 3));
    fork
      generate_symbols(100);
      begin
        longint total = 100 * (2 * segs + 1) * carriers_of(MODE_3);
        dp_reset_at(total / 5 + longint'($urandom_range(1000, 0)), 0);
        dp_reset_at(total / 2 + longint'($urandom_range(1000, 0)), 1);
      end
    join
    drain();
    // full reset clears the table, which is loaded again before the stream resumes
    stream_stop = 1;
    repeat (10) @(posedge i_clk);
    reset_all();
    table_check(2, 7);
    reload_and_stream(segs);
  endtask

  // i_rst_n in mid-stream, the cell in flight still offered in the first cycle after
  task automatic full_reset_at(input longint cells);
    while (accepted < cells) @(posedge i_clk);
    rst_n <= 1'b0;
    dp_rst_n <= 1'b0;
    repeat ($urandom_range(6, 1)) @(posedge i_clk);
    rst_n <= 1'b1;
    dp_rst_n <= 1'b1;
  endtask

  task automatic test_full_reset();
    int segs = (SEGMENTS > 1) ? 1 : 0;
    reset_all();
    load_tables(100);
    // valid at 100% keeps a cell offered at the reset and in the first cycle after it
    in_valid_percent = 100;
    out_ready_percent = 70;
    frame_length = 40;
    configure(MODE_3, make_set(0, 1, 2, segs, 1, segs, 3));
    fork
      generate_symbols(60);
      full_reset_at(longint'(20 * (2 * segs + 1) * carriers_of(MODE_3) + $urandom_range(1000, 0)));
    join
    drain();

    // the cleared table reads 0, and the stream resumes on a reloaded table; mode 3 is in
    // use again since the first cell after the reset, so the reload follows a datapath reset
    stream_stop = 1;
    repeat (10) @(posedge i_clk);
    dp_rst_n <= 1'b0;
    repeat (3) @(posedge i_clk);
    dp_rst_n <= 1'b1;
    @(posedge i_clk);
    table_check(2, 7);
    table_check(0, 95);
    reload_and_stream(segs);
  endtask

  // random configurations, restarts, invalid input cells and flow control
  task automatic test_random();
    int frames;
    if (!$value$plusargs("frames=%d", frames)) frames = 20;
    reset_all();
    load_tables(100);
    in_valid_percent = 75;
    out_ready_percent = 65;
    invalid_per_million = 20;
    for (int f = 0; f < frames; f++) begin
      zk_mode_e mode = zk_mode_e'($urandom_range(2, 0));
      int budget = (mode == MODE_1) ? 8 : (mode == MODE_2) ? 4 : 2;
      int count_a = $urandom_range(budget, 1);
      int count_b = $urandom_range(budget, 0);
      int count_c = $urandom_range(budget, 0);
      if (SEGMENTS == 1) begin
        count_a = 1;
        count_b = 0;
        count_c = 0;
      end
      frame_length = $urandom_range(40, 8);
      // the previous mode is kept most of the time so that lines fill
      if (f > 0 && $urandom_range(3, 0) != 0) mode = gen_mode;
      configure(mode, make_set(
                $urandom_range(
                    5, 0
                ) == 0,
                count_a,
                $urandom_range(
                    3, 0
                ),
                count_b,
                int'($urandom_range(
                    4, 0
                )) - 1,
                count_c,
                $urandom_range(
                    3, 0)
                ));
      generate_symbols(frame_length);
      if ($urandom_range(3, 0) == 0) begin
        pulse_layer_restart($urandom_range(LAYERS - 1, 0));
      end
    end
    drain();
  endtask

  // cover points
  covergroup cg_tdi_length with function sample (zk_mode_e cell_mode, logic [1:0] length);
    mode_out: coverpoint cell_mode {bins value[] = {MODE_1, MODE_2, MODE_3};}
    length_out: coverpoint length {bins value[] = {[0 : 3]};}
    mode_length: cross mode_out, length_out;
  endgroup

  cg_tdi_length length_cover = new;

  always @(posedge i_clk) begin
    if (rst_n && dp_rst_n && out_valid && out_ready && out_tag.valid &&
        int'(out_tag.layer) < LAYERS_MAX) begin
      length_cover.sample(drive_mode, drive_sets[out_tag.epoch[0]].layer[int'(out_tag.layer)].interleave);
    end
  end

  zk_reset_cover u_reset_cover (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n),
      .i_dp_rst_n(dp_rst_n),
      .i_traffic (in_valid)
  );

endmodule
