module zk_fft
  import zk_build_pkg::*;
  import zk_pkg::*;
  import zk_fft_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_dp_rst_n,
    input  logic                           i_test_mode,
    input  logic                           i_enable,
    input  zk_mode_e                       i_mode,
    input  logic                           i_prune,
    input  logic        [FFT_MARGIN_W-1:0] i_prune_margin,
    input  logic                           i_td_valid,
    input  zk_sample_t                     i_td_data,
    input  zk_td_tag_t                     i_td_tag,
    output logic                           o_fd_valid,
    input  logic                           i_fd_ready,
    output zk_cplx_t                       o_fd_data,
    output zk_tag_t                        o_fd_tag,
    output zk_fft_exp_t                    o_fd_exp,
    output logic signed [      SAMPLE_W:0] o_fd_move,
    input  logic                           i_job_valid,
    output logic                           o_job_ready,
    input  zk_cplx_t                       i_job_data,
    input  logic                           i_job_narrow,
    output logic                           o_prof_valid,
    input  logic                           i_prof_ready,
    output zk_cplx_t                       o_prof_data,
    output zk_fft_exp_t                    o_prof_exp,
    output logic                           o_prof_last,
    output logic                           o_overrun,
    output logic                           o_busy
);

  localparam int DEPTH = 1 << FFT_LOG2_MAX;

  typedef enum logic [2:0] {
    BUF_FREE,
    BUF_COLLECT,
    BUF_FULL,
    BUF_ENGINE,
    BUF_JOB,
    BUF_DRAIN
  } buf_state_e;

  typedef enum logic [1:0] {
    JOB_NONE,
    JOB_LOAD,
    JOB_WAIT,
    JOB_RUN
  } job_state_e;

  logic rst_n;
  assign rst_n = i_rst_n && i_dp_rst_n;

  // clock groups, see the gates below
  logic collect_clk;
  logic engine_clk;
  logic symbol_out_clk;
  logic job_out_clk;
  logic control_clk;
  logic collect_busy;

  buf_state_e buf_state_r[FFT_BUFFERS];
  zk_fft_buf_t collect_buf_r;
  zk_fft_buf_t full_buf_r;
  zk_fft_buf_t engine_buf_r[2];
  zk_fft_buf_t drain_buf_r;
  zk_fft_buf_t job_buf_r;
  logic engine_job_r;
  job_state_e job_state_r;
  logic overrun_r;

  // buffer search
  logic free_found;
  zk_fft_buf_t free_buf;
  logic full_found;

  always_comb begin
    free_found = 1'b0;
    free_buf   = '0;
    full_found = 1'b0;
    for (int index = FFT_BUFFERS - 1; index >= 0; index--) begin
      if (buf_state_r[index] == BUF_FREE) begin
        free_found = 1'b1;
        free_buf   = zk_fft_buf_t'(index);
      end
      if (buf_state_r[index] == BUF_FULL) begin
        full_found = 1'b1;
      end
    end
  end

  // collection
  logic collect_wr_en;
  zk_fft_addr_t collect_wr_addr;
  zk_fft_word_t collect_wr_data;
  logic collect_complete;
  zk_mode_e collect_mode;
  logic collect_prune;
  logic [FFT_MARGIN_W-1:0] collect_margin;
  logic [FFT_BITS_W-1:0] collect_bits;
  logic collect_impulse;
  logic signed [SAMPLE_W:0] collect_move;

  zk_fft_collect u_collect (
      .i_clk     (collect_clk),
      .i_rst_n   (rst_n),
      .i_enable  (i_enable),
      .i_mode    (i_mode),
      .i_prune   (i_prune || SMALL_BUILD),
      .i_margin  (i_prune_margin),
      .i_td_valid(i_td_valid),
      .i_td_data (i_td_data),
      .i_td_tag  (i_td_tag),
      .o_wr_en   (collect_wr_en),
      .o_wr_addr (collect_wr_addr),
      .o_wr_data (collect_wr_data),
      .o_complete(collect_complete),
      .o_mode    (collect_mode),
      .o_prune   (collect_prune),
      .o_margin  (collect_margin),
      .o_bits    (collect_bits),
      .o_impulse (collect_impulse),
      .o_move    (collect_move),
      .o_busy    (collect_busy)
  );

  zk_mode_e full_mode_r;
  logic full_prune_r;
  logic [FFT_MARGIN_W-1:0] full_margin_r;
  logic [FFT_BITS_W-1:0] full_bits_r;
  logic full_impulse_r;
  logic signed [SAMPLE_W:0] full_move_r;

  always_ff @(posedge control_clk) begin
    if (collect_complete && free_found) begin
      full_mode_r <= collect_mode;
      full_prune_r <= collect_prune;
      full_margin_r <= collect_margin;
      full_bits_r <= collect_bits;
      full_impulse_r <= collect_impulse;
      full_move_r <= collect_move;
    end
  end

  // carrier range of the waiting window
  logic [CARRIER_W-1:0] segment_carriers;
  zk_carrier_t band_last;
  zk_carrier_t band_center;
  zk_carrier_t range_first;
  zk_carrier_t range_last;
  zk_fft_addr_t range_bin;
  zk_fft_addr_t range_last_offset;

  always_comb begin
    case (full_mode_r)
      MODE_1:  segment_carriers = 13'd108;
      MODE_2:  segment_carriers = 13'd216;
      MODE_3:  segment_carriers = 13'd432;
      default: segment_carriers = 13'd432;
    endcase
  end

  assign band_last = (segment_carriers << 3) + (segment_carriers << 2) + segment_carriers;
  assign band_center = band_last >> 1;
  assign range_first = full_prune_r ? (segment_carriers << 2) + (segment_carriers << 1)
      - CARRIER_W'(full_margin_r) : '0;
  assign range_last = full_prune_r ? (segment_carriers << 3) - segment_carriers - 13'd1
      + CARRIER_W'(full_margin_r) : band_last;
  assign range_bin = zk_fft_addr_t'(range_first - band_center);
  assign range_last_offset = zk_fft_addr_t'(range_last - range_first);

  // engine
  logic engine_idle;
  logic symbol_start;
  logic job_run_start;
  logic engine_start;
  logic engine_rd_en;
  zk_fft_addr_t engine_rd_addr;
  logic engine_rd_buf;
  zk_fft_word_t engine_rd_data;
  logic engine_wr_en;
  zk_fft_addr_t engine_wr_addr;
  logic engine_wr_buf;
  zk_fft_word_t engine_wr_data;
  logic engine_done;
  zk_fft_exp_t engine_exp;
  logic engine_result_buf;
  logic engine_busy;
  zk_fft_log2_t engine_log2;
  logic [FFT_BITS_W-1:0] engine_bits;
  zk_fft_log2_t job_log2_r;
  logic [FFT_BITS_W-1:0] job_bits_r;

  assign engine_idle   = !engine_busy;
  assign symbol_start  = engine_idle && full_found && free_found && !collect_complete;
  assign job_run_start = engine_idle && (job_state_r == JOB_WAIT) && !symbol_start;
  assign engine_start  = symbol_start || job_run_start;
  assign engine_log2   = symbol_start ? symbol_log2(full_mode_r) : job_log2_r;
  assign engine_bits   = symbol_start ? full_bits_r : job_bits_r;

  zk_fft_engine u_engine (
      .i_clk        (engine_clk),
      .i_rst_n      (rst_n),
      .i_start      (engine_start),
      .i_in_place   (job_run_start),
      .i_log2       (engine_log2),
      .i_bits       (engine_bits),
      .i_prune      (symbol_start && full_prune_r),
      .i_first      (range_bin),
      .i_last_offset(range_last_offset),
      .o_rd_en      (engine_rd_en),
      .o_rd_addr    (engine_rd_addr),
      .o_rd_buf     (engine_rd_buf),
      .i_rd_data    (engine_rd_data),
      .o_wr_en      (engine_wr_en),
      .o_wr_addr    (engine_wr_addr),
      .o_wr_buf     (engine_wr_buf),
      .o_wr_data    (engine_wr_data),
      .o_done       (engine_done),
      .o_exp        (engine_exp),
      .o_result_buf (engine_result_buf),
      .o_busy       (engine_busy)
  );

  zk_mode_e symbol_mode_r;
  logic symbol_impulse_r;
  logic signed [SAMPLE_W:0] symbol_move_r;
  zk_carrier_t symbol_first_r;
  zk_carrier_t symbol_last_r;
  zk_fft_addr_t symbol_bin_r;

  always_ff @(posedge control_clk) begin
    if (symbol_start) begin
      symbol_mode_r <= full_mode_r;
      symbol_first_r <= range_first;
      symbol_last_r <= range_last;
      symbol_bin_r <= range_bin;
      symbol_impulse_r <= full_impulse_r;
      symbol_move_r <= full_move_r;
    end
  end

  logic symbol_out_rd_en;
  zk_fft_addr_t symbol_out_rd_addr;
  zk_fft_word_t symbol_out_rd_data;
  logic symbol_out_done;
  logic symbol_out_busy;
  logic symbol_out_first;
  zk_carrier_t symbol_out_index;
  logic symbol_out_start;
  logic symbol_out_valid;
  logic symbol_out_last;
  zk_carrier_t symbol_out_last_index_r;
  zk_fft_exp_t out_exp_r;
  logic out_impulse_r;
  logic signed [SAMPLE_W:0] out_move_r;

  assign symbol_out_start = engine_done && !engine_job_r;

  always_ff @(posedge control_clk) begin
    if (symbol_out_start) begin
      out_exp_r <= engine_exp;
      out_impulse_r <= symbol_impulse_r;
      out_move_r <= symbol_move_r;
      symbol_out_last_index_r <= symbol_last_r;
    end
  end

  zk_fft_readout #(
      .SWAP(1'b0)
  ) u_symbol_out (
      .i_clk       (symbol_out_clk),
      .i_rst_n     (rst_n),
      .i_start     (symbol_out_start),
      .i_log2      (symbol_log2(symbol_mode_r)),
      .i_bin       (symbol_bin_r),
      .i_index     (symbol_first_r),
      .i_last_index(symbol_last_r),
      .o_rd_en     (symbol_out_rd_en),
      .o_rd_addr   (symbol_out_rd_addr),
      .i_rd_data   (symbol_out_rd_data),
      .o_valid     (symbol_out_valid),
      .i_ready     (i_fd_ready),
      .o_data      (o_fd_data),
      .o_index     (symbol_out_index),
      .o_first     (symbol_out_first),
      .o_last      (symbol_out_last),
      .o_done      (symbol_out_done),
      .o_busy      (symbol_out_busy)
  );

  always_comb begin
    o_fd_tag = '0;
    o_fd_tag.symbol_start = symbol_out_first;
    o_fd_tag.carrier = symbol_out_index;
    o_fd_tag.impulse = out_impulse_r;
  end
  assign o_fd_exp  = out_exp_r;
  assign o_fd_move = out_move_r;

  // job load
  logic job_alloc;
  logic job_take;
  logic job_wr_en_r;
  zk_fft_addr_t job_wr_addr_r;
  zk_fft_word_t job_wr_data_r;
  zk_fft_addr_t job_count_r;
  logic job_load_last;
  zk_fft_addr_t job_mask;
  zk_fft_exp_t job_exp_r;
  logic job_narrow;

  // the small build's N/4 job already has the narrow size
  assign job_narrow = i_job_narrow && !SMALL_BUILD;
  assign job_alloc = (job_state_r == JOB_NONE) && i_enable && i_job_valid && engine_idle
      && !full_found && free_found && !collect_complete;
  assign o_job_ready = rst_n && (job_state_r == JOB_LOAD);
  assign job_take = i_job_valid && o_job_ready;
  assign job_load_last = job_take && (job_count_r == job_mask);


  always_ff @(posedge control_clk) begin
    if (!rst_n) begin
      job_wr_en_r <= 1'b0;
    end else if (job_take || job_wr_en_r) begin
      job_wr_en_r <= job_take;
    end
  end

  always_ff @(posedge control_clk) begin
    if (job_alloc) begin
      job_log2_r  <= symbol_log2(i_mode) - (job_narrow ? JOB_NARROW_LOG2 : JOB_LOG2);
      job_count_r <= '0;
      job_bits_r  <= '0;
    end else if (job_take) begin
      job_count_r <= job_count_r + 1'b1;
      job_bits_r <= job_bits_r | word_bits(i_job_data.re) | word_bits(i_job_data.im);
      job_wr_addr_r <= job_count_r;
      job_wr_data_r.re <= i_job_data.im;
      job_wr_data_r.im <= i_job_data.re;
    end
  end

  always_ff @(posedge control_clk) begin
    if (engine_done && engine_job_r) begin
      job_exp_r <= engine_exp;
    end
  end

  logic job_out_rd_en;
  zk_fft_addr_t job_out_rd_addr;
  zk_fft_word_t job_out_rd_data;
  logic job_out_done;
  logic job_out_busy;
  logic job_out_start;
  logic job_out_valid;
  zk_carrier_t job_out_index;
  logic job_out_first;
  zk_carrier_t job_out_last_index;

  assign job_out_start = engine_done && engine_job_r;
  assign job_mask = ~({FFT_ADDR_W{1'b1}} << job_log2_r);
  assign job_out_last_index = zk_carrier_t'(job_mask);

  zk_fft_readout #(
      .SWAP(1'b1)
  ) u_job_out (
      .i_clk       (job_out_clk),
      .i_rst_n     (rst_n),
      .i_start     (job_out_start),
      .i_log2      (job_log2_r),
      .i_bin       ('0),
      .i_index     ('0),
      .i_last_index(job_out_last_index),
      .o_rd_en     (job_out_rd_en),
      .o_rd_addr   (job_out_rd_addr),
      .i_rd_data   (job_out_rd_data),
      .o_valid     (job_out_valid),
      .i_ready     (i_prof_ready),
      .o_data      (o_prof_data),
      .o_index     (job_out_index),
      .o_first     (job_out_first),
      .o_last      (o_prof_last),
      .o_done      (job_out_done),
      .o_busy      (job_out_busy)
  );

  // no transfer is presented while either reset is low
  assign o_fd_valid   = rst_n && symbol_out_valid;
  assign o_prof_valid = rst_n && job_out_valid;
  assign o_prof_exp   = job_exp_r;

  // buffer ownership
  always_ff @(posedge control_clk) begin
    if (!rst_n) begin
      buf_state_r[0] <= BUF_COLLECT;
      for (int index = 1; index < FFT_BUFFERS; index++) begin
        buf_state_r[index] <= BUF_FREE;
      end
      collect_buf_r <= '0;
      job_state_r <= JOB_NONE;
      engine_job_r <= 1'b0;
      overrun_r <= 1'b0;
    end else begin
      if (collect_complete || overrun_r) begin
        overrun_r <= collect_complete && !free_found;
      end

      if (collect_complete && free_found) begin
        buf_state_r[collect_buf_r] <= BUF_FULL;
        buf_state_r[free_buf] <= BUF_COLLECT;
        collect_buf_r <= free_buf;
      end

      if (symbol_start) begin
        buf_state_r[full_buf_r] <= BUF_ENGINE;
        buf_state_r[free_buf] <= BUF_ENGINE;
        engine_job_r <= 1'b0;
      end

      if (job_alloc) begin
        buf_state_r[free_buf] <= BUF_JOB;
        job_state_r <= JOB_LOAD;
      end else if (job_load_last) begin
        job_state_r <= JOB_WAIT;
      end else if (job_run_start) begin
        job_state_r  <= JOB_RUN;
        engine_job_r <= 1'b1;
      end else if (job_out_done) begin
        buf_state_r[job_buf_r] <= BUF_FREE;
        job_state_r <= JOB_NONE;
      end

      if (engine_done && !engine_job_r) begin
        buf_state_r[engine_buf_r[engine_result_buf]]  <= BUF_DRAIN;
        buf_state_r[engine_buf_r[!engine_result_buf]] <= BUF_FREE;
      end

      if (symbol_out_done) begin
        buf_state_r[drain_buf_r] <= BUF_FREE;
      end
    end
  end

  always_ff @(posedge control_clk) begin
    if (collect_complete && free_found) begin
      full_buf_r <= collect_buf_r;
    end
    if (symbol_start) begin
      engine_buf_r[0] <= full_buf_r;
      engine_buf_r[1] <= free_buf;
    end else if (job_run_start) begin
      engine_buf_r[0] <= job_buf_r;
      engine_buf_r[1] <= job_buf_r;
    end
    if (engine_done && !engine_job_r) begin
      drain_buf_r <= engine_buf_r[engine_result_buf];
    end
    if (job_alloc) begin
      job_buf_r <= free_buf;
    end
  end

  // buffer ports
  zk_fft_word_t ram_rdata[FFT_BUFFERS];
  zk_fft_buf_t engine_rd_phys;
  zk_fft_buf_t engine_wr_phys;
  logic [FFT_BUFFERS-1:0] ram_ce;
  logic [FFT_BUFFERS-1:0] ram_we;
  zk_fft_addr_t ram_addr[FFT_BUFFERS];
  zk_fft_word_t ram_wdata[FFT_BUFFERS];

  assign engine_rd_phys = engine_buf_r[engine_rd_buf];
  assign engine_wr_phys = engine_buf_r[engine_wr_buf];

  for (genvar index = 0; index < FFT_BUFFERS; index++) begin : g_buffer
    logic collect_hit;
    logic engine_rd_hit;
    logic engine_wr_hit;
    logic job_wr_hit;
    logic symbol_out_hit;
    logic job_out_hit;

    assign collect_hit = collect_wr_en && (collect_buf_r == zk_fft_buf_t'(index));
    assign engine_rd_hit = engine_rd_en && (engine_rd_phys == zk_fft_buf_t'(index));
    assign engine_wr_hit = engine_wr_en && (engine_wr_phys == zk_fft_buf_t'(index));
    assign job_wr_hit = job_wr_en_r && (job_buf_r == zk_fft_buf_t'(index));
    assign symbol_out_hit = symbol_out_rd_en && (drain_buf_r == zk_fft_buf_t'(index));
    assign job_out_hit = job_out_rd_en && (job_buf_r == zk_fft_buf_t'(index));

    assign ram_ce[index] = collect_hit || engine_rd_hit || engine_wr_hit || job_wr_hit
        || symbol_out_hit || job_out_hit;
    assign ram_we[index] = collect_hit || engine_wr_hit || job_wr_hit;

    always_comb begin
      if (collect_hit) begin
        ram_addr[index]  = collect_wr_addr;
        ram_wdata[index] = collect_wr_data;
      end else if (engine_wr_hit) begin
        ram_addr[index]  = engine_wr_addr;
        ram_wdata[index] = engine_wr_data;
      end else if (job_wr_hit) begin
        ram_addr[index]  = job_wr_addr_r;
        ram_wdata[index] = job_wr_data_r;
      end else if (engine_rd_hit) begin
        ram_addr[index]  = engine_rd_addr;
        ram_wdata[index] = engine_wr_data;
      end else if (symbol_out_hit) begin
        ram_addr[index]  = symbol_out_rd_addr;
        ram_wdata[index] = engine_wr_data;
      end else begin
        ram_addr[index]  = job_out_rd_addr;
        ram_wdata[index] = engine_wr_data;
      end
    end

    zk_spram #(
        .DEPTH(DEPTH),
        .WIDTH($bits(zk_fft_word_t))
    ) u_buffer (
        .i_clk  (i_clk),
        .i_test_mode(i_test_mode),
        .i_ce   (ram_ce[index]),
        .i_we   (ram_we[index]),
        .i_addr (ram_addr[index]),
        .i_wdata(ram_wdata[index]),
        .o_rdata(ram_rdata[index]),
        .i_sleep(1'b0)
    );

`ifndef SYNTHESIS
    a_one_client :
    assert property (@(posedge i_clk) disable iff (!rst_n) $onehot0(
        {collect_hit, engine_rd_hit, engine_wr_hit, job_wr_hit, symbol_out_hit, job_out_hit}
    ));
`endif
  end

  assign engine_rd_data = ram_rdata[engine_rd_phys];
  assign symbol_out_rd_data = ram_rdata[drain_buf_r];
  assign job_out_rd_data = ram_rdata[job_buf_r];

  // a group runs while it holds work, and the control registers only on the
  // clocks that change them; the buffer macros take the free-running clock, since
  // their chip enables already mark every access
  zk_idle_cg u_collect_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(rst_n),
      .i_test_mode(i_test_mode),
      .i_activity(i_td_valid || collect_busy),
      .o_clk     (collect_clk)
  );

  zk_idle_cg u_engine_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(rst_n),
      .i_test_mode(i_test_mode),
      .i_activity(engine_start || engine_busy),
      .o_clk     (engine_clk)
  );

  zk_idle_cg u_symbol_out_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(rst_n),
      .i_test_mode(i_test_mode),
      .i_activity(symbol_out_start || symbol_out_busy),
      .o_clk     (symbol_out_clk)
  );

  zk_idle_cg u_job_out_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(rst_n),
      .i_test_mode(i_test_mode),
      .i_activity(job_out_start || job_out_busy),
      .o_clk     (job_out_clk)
  );

  zk_idle_cg u_control_gate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(rst_n),
      .i_test_mode(i_test_mode),
      .i_activity(collect_complete || overrun_r || symbol_start || job_alloc || job_take
          || job_wr_en_r || job_run_start || engine_done || symbol_out_done || job_out_done),
      .o_clk     (control_clk)
  );

  assign o_overrun = overrun_r;
  assign o_busy = engine_busy || symbol_out_busy || job_out_busy || (job_state_r != JOB_NONE);

`ifndef SYNTHESIS
  logic [1:0] collecting;
  logic [1:0] waiting;
  always_comb begin
    collecting = '0;
    waiting = '0;
    for (int index = 0; index < FFT_BUFFERS; index++) begin
      collecting += 2'(buf_state_r[index] == BUF_COLLECT);
      waiting += 2'(buf_state_r[index] == BUF_FULL);
    end
  end

  a_one_collecting :
  assert property (@(posedge i_clk) disable iff (!rst_n) collecting == 2'd1);
  a_one_waiting :
  assert property (@(posedge i_clk) disable iff (!rst_n) waiting <= 2'd1);
  a_symbol_out_idle :
  assert property (@(posedge i_clk) disable iff (!rst_n) symbol_out_start |-> !symbol_out_busy);
  a_fd_valid_held :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      (o_fd_valid && !i_fd_ready) |=> (o_fd_valid && $stable(
      o_fd_data
  ) && $stable(
      o_fd_tag
  )));
  a_prof_valid_held :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      (o_prof_valid && !i_prof_ready) |=> (o_prof_valid && $stable(
      o_prof_data
  )));
  a_symbol_last_index :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      (o_fd_valid && symbol_out_last) |-> (symbol_out_index == symbol_out_last_index_r));
  a_job_first_index :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      o_prof_valid |-> (job_out_first == (job_out_index == '0)) && (job_out_index <= job_out_last_index));
  a_no_output_in_reset :
  assert property (@(posedge i_clk) !rst_n |-> !o_fd_valid && !o_prof_valid && !o_job_ready);
`endif

endmodule
