module tb_zk_chest;
  import zk_pkg::*;
  import zk_chest_pkg::*;

  localparam int RESET_CYCLES = 7;
  localparam int CSI_AVERAGE = 14;
  localparam int MIN_NEAR_CELLS = 200;
  // points are checked where the true |H|^2 in the units of the estimate is 2^12 or more
  localparam real POINT_MIN_POWER = 4096.0;

  logic clk = 1'b0;
  logic rst_n;
  logic dp_rst_n;
  always #1 clk = ~clk;

  zk_mode_e mode;
  zk_mode_e dut_mode;
  logic [1:0] mode_noise;
  int mode_scramble;
  int csi_scale;
  zk_gi_e gi;
  logic [15:0] threshold;
  zk_param_set_t param_sets[2];
  logic fd_valid;
  logic fd_ready;
  zk_cplx_t fd_data;
  zk_tag_t fd_tag;
  logic signed [7:0] fd_exp;
  logic cell_valid;
  logic cell_ready;
  zk_cell_t cell_data;
  zk_tag_t cell_tag;
  logic job_valid;
  logic job_ready;
  zk_cplx_t job_data;
  logic job_narrow;
  logic prof_valid;
  logic prof_ready;
  zk_cplx_t prof_data;
  logic prof_last;
  logic [7:0] prof_exp;
  logic path_valid;
  logic [12:0] first_path;
  logic [12:0] last_path;
  logic busy;

  zk_chest dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_dp_rst_n      (dp_rst_n),
      .i_test_mode     (1'b0),
      .i_mode          (dut_mode),
      .i_gi            (gi),
      .i_param_sets    (param_sets),
      .i_fd_valid      (fd_valid),
      .o_fd_ready      (fd_ready),
      .i_fd_data       (fd_data),
      .i_fd_tag        (fd_tag),
      .i_fd_exp        (fd_exp),
      .o_cell_valid    (cell_valid),
      .i_cell_ready    (cell_ready),
      .o_cell_data     (cell_data),
      .o_cell_tag      (cell_tag),
      .i_path_threshold(threshold),
      .i_job_ready     (job_ready),
      .i_prof_valid    (prof_valid),
      .i_prof_data     (prof_data),
      .i_prof_exp      (prof_exp),
      .i_prof_last     (prof_last),
      .o_job_valid     (job_valid),
      .o_job_data      (job_data),
      .o_job_narrow    (job_narrow),
      .o_prof_ready    (prof_ready),
      .o_path_valid    (path_valid),
      .o_first_path    (first_path),
      .o_last_path     (last_path),
      .o_busy          (busy)
  );

  // stimulus and expected cells
  int in_count;
  int in_re[];
  int in_im[];
  int in_field[][11];
  int count_before;
  int count_after;
  int out_total;
  int tolerance;
  int exp_first[];
  int exp_symbol[];
  int exp_index[];
  int exp_segment[];
  int exp_layer[];
  int exp_impulse[];
  int exp_valid[];
  int exp_coherent[];
  int exp_i[];
  int exp_q[];
  real exp_ht_re[];
  real exp_ht_im[];
  real exp_hf_re[];
  real exp_hf_im[];
  int exp_fade[];
  int exp_est_fade[];
  int exp_cell_i[];
  int exp_cell_q[];
  int exp_csi[];
  int exp_near[];
  int wide_cells;
  int min_wide;
  int reset_kind;
  int reset_at;
  int restart_index;
  int wait_idle;
  int valid_pct;
  int ready_pct;
  int min_est_fades;
  int sdr_target;
  longint cycles;

  // profile jobs: expected job points, the result zk_fft returns and the report
  int job_count;
  int job_symbol[];
  int job_size[];
  int job_narrow_exp[];
  int job_reported[];
  int job_first[];
  int job_last[];
  int job_exp[];
  int job_x_re[][];
  int job_x_im[][];
  int job_z_re[][];
  int job_z_im[][];
  int sym_threshold[];

  task automatic load_jobs();
    int fd;
    int code;
    int shift;
    fd = $fopen("jobs.txt", "r");
    if (fd == 0) $fatal(1, "jobs.txt missing");
    code = $fscanf(fd, "%d", job_count);
    if (code != 1) $fatal(1, "jobs.txt header unparsed");
    job_symbol = new[job_count];
    job_size = new[job_count];
    job_narrow_exp = new[job_count];
    job_reported = new[job_count];
    job_first = new[job_count];
    job_last = new[job_count];
    job_exp = new[job_count];
    job_x_re = new[job_count];
    job_x_im = new[job_count];
    job_z_re = new[job_count];
    job_z_im = new[job_count];
    for (int j = 0; j < job_count; j++) begin
      code = $fscanf(fd, "%d %d %d %d %d %d %d %d", job_symbol[j], job_size[j], job_narrow_exp[j],
                     job_reported[j], job_first[j], job_last[j], shift, job_exp[j]);
      if (code != 8) $fatal(1, "jobs.txt job %0d unparsed", j);
      job_x_re[j] = new[job_size[j]];
      job_x_im[j] = new[job_size[j]];
      job_z_re[j] = new[job_size[j]];
      job_z_im[j] = new[job_size[j]];
      for (int k = 0; k < job_size[j]; k++) begin
        code = $fscanf(fd, "%d %d %d %d", job_x_re[j][k], job_x_im[j][k], job_z_re[j][k],
                       job_z_im[j][k]);
        if (code != 4) $fatal(1, "jobs.txt job %0d point %0d unparsed", j, k);
      end
    end
    $fclose(fd);
    fd = $fopen("threshold.txt", "r");
    if (fd == 0) $fatal(1, "threshold.txt missing");
    sym_threshold = new[1024];
    for (int n = 0; n < 1024; n++) begin
      code = $fscanf(fd, "%d", sym_threshold[n]);
      if (code != 1) break;
    end
    $fclose(fd);
  endtask

  // modulations, mode, GI, segment counts and partial flag of one parameter set
  task automatic read_params(input string name, output int mods[3], output int mode_index,
                             output int gi_index, output int counts[3], output int partial);
    int fd;
    int code;
    fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "%s missing", name);
    code = $fscanf(fd, "%d %d %d %d %d %d %d %d %d", mods[0], mods[1], mods[2], mode_index, gi_index,
                   counts[0], counts[1], counts[2], partial);
    if (code != 9) $fatal(1, "%s unparsed", name);
    $fclose(fd);
  endtask

  task automatic load_files();
    int fd;
    int code;
    int mods[3];
    int counts[3];
    int partial;
    int mode_index;
    int gi_index;
    read_params("params.txt", mods, mode_index, gi_index, counts, partial);
    mode = zk_mode_e'(mode_index);
    gi = zk_gi_e'(gi_index);
    for (int e = 0; e < 2; e++) begin
      param_sets[e] = '0;
      param_sets[e].partial = partial[0];
      for (int layer = 0; layer < 3; layer++) begin
        param_sets[e].layer[layer].modulation = zk_mod_e'(mods[layer]);
        param_sets[e].layer[layer].segments = 4'(counts[layer]);
      end
    end
    // the set of epoch 1, which differs where a test switches a layer's modulation
    read_params("params_next.txt", mods, mode_index, gi_index, counts, partial);
    for (int layer = 0; layer < 3; layer++) begin
      param_sets[1].layer[layer].modulation = zk_mod_e'(mods[layer]);
    end
    fd = $fopen("plan.txt", "r");
    if (fd == 0) $fatal(1, "plan.txt missing");
    code = $fscanf(fd, "%d %d %d %d", reset_kind, reset_at, restart_index, wait_idle);
    if (code != 4) $fatal(1, "plan.txt unparsed");
    $fclose(fd);
    load_jobs();
    fd = $fopen("input.txt", "r");
    if (fd == 0) $fatal(1, "input.txt missing");
    code = $fscanf(fd, "%d", in_count);
    in_re = new[in_count];
    in_im = new[in_count];
    in_field = new[in_count];
    for (int n = 0; n < in_count; n++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d",
          in_re[n],
          in_im[n],
          in_field[n][0],
          in_field[n][1],
          in_field[n][2],
          in_field[n][3],
          in_field[n][4],
          in_field[n][5],
          in_field[n][6],
          in_field[n][7],
          in_field[n][8],
          in_field[n][9],
          in_field[n][10]
      );
      if (code != 13) $fatal(1, "input.txt line %0d unparsed", n);
    end
    $fclose(fd);
    fd = $fopen("expected.txt", "r");
    if (fd == 0) $fatal(1, "expected.txt missing");
    code = $fscanf(fd, "%d %d %d %d", count_before, count_after, tolerance, wide_cells);
    if (code != 4) $fatal(1, "expected.txt header unparsed");
    out_total = count_before + count_after;
    exp_first = new[out_total];
    exp_symbol = new[out_total];
    exp_index = new[out_total];
    exp_segment = new[out_total];
    exp_layer = new[out_total];
    exp_impulse = new[out_total];
    exp_valid = new[out_total];
    exp_coherent = new[out_total];
    exp_i = new[out_total];
    exp_q = new[out_total];
    exp_ht_re = new[out_total];
    exp_ht_im = new[out_total];
    exp_hf_re = new[out_total];
    exp_hf_im = new[out_total];
    exp_fade = new[out_total];
    exp_est_fade = new[out_total];
    exp_cell_i = new[out_total];
    exp_cell_q = new[out_total];
    exp_csi = new[out_total];
    exp_near = new[out_total];
    for (int n = 0; n < out_total; n++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %f %f %f %f %d %d %d %d %d %d",
          exp_first[n],
          exp_symbol[n],
          exp_index[n],
          exp_segment[n],
          exp_layer[n],
          exp_impulse[n],
          exp_valid[n],
          exp_coherent[n],
          exp_i[n],
          exp_q[n],
          exp_ht_re[n],
          exp_ht_im[n],
          exp_hf_re[n],
          exp_hf_im[n],
          exp_fade[n],
          exp_est_fade[n],
          exp_cell_i[n],
          exp_cell_q[n],
          exp_csi[n],
          exp_near[n]
      );
      if (code != 20) $fatal(1, "expected.txt line %0d unparsed", n);
    end
    $fclose(fd);
  endtask

  // reset plan: the chosen reset is asserted once reset_at carriers were taken,
  // and the driver offers the first carrier of the next symbol throughout it. With
  // wait_idle the driver holds carrier reset_at back and the reset waits for o_busy low.
  logic bench_rst_n;
  logic in_reset;
  logic reset_done;
  logic after_reset;
  int   reset_count;
  int   in_pos;

  always_ff @(posedge clk) begin
    if (!bench_rst_n) begin
      in_reset <= 1'b0;
      reset_done <= 1'b0;
      reset_count <= 0;
    end else if (in_reset) begin
      reset_count <= reset_count + 1;
      if (reset_count == RESET_CYCLES - 1) begin
        in_reset   <= 1'b0;
        reset_done <= 1'b1;
      end
    end else if (reset_kind != 0 && !reset_done && (reset_job_point < 0 ? in_pos >= reset_at &&
                 (wait_idle == 0 || !busy) : send_reset_due)) begin
      in_reset <= 1'b1;
    end
  end

  always_comb begin
    rst_n = bench_rst_n && !(in_reset && reset_kind == 1);
    dp_rst_n = bench_rst_n && !(in_reset && reset_kind == 2);
  end

  always_ff @(posedge clk) begin
    after_reset <= bench_rst_n && in_reset;
    if (bench_rst_n && in_reset) begin
      if (fd_ready) $fatal(1, "o_fd_ready high in reset");
      if (cell_valid) $fatal(1, "o_cell_valid high in reset");
      if (job_valid) $fatal(1, "o_job_valid high in reset");
      if (path_valid) $fatal(1, "o_path_valid high in reset");
    end
    if (bench_rst_n && after_reset && !in_reset && !(fd_valid && fd_ready)) begin
      $fatal(1, "carrier offered in the first cycle after reset was not taken");
    end
  end

  // with +busy_check, o_busy must be high from the second clock after a symbol's first carrier
  // is taken, because the symbol is then in the unit, whether or not the next carrier is offered.
  // +start_gap holds the next carrier back for that many clocks after every first carrier.
  int busy_check;
  int start_gap;
  int gap_left;
  logic [1:0] start_taken_r;
  always_ff @(posedge clk) begin
    if (!bench_rst_n || in_reset) gap_left <= 0;
    else if (fd_valid && fd_ready && fd_tag.symbol_start) gap_left <= start_gap;
    else if (gap_left != 0) gap_left <= gap_left - 1;
  end
  always_ff @(posedge clk) begin
    start_taken_r <= {start_taken_r[0], rst_n && dp_rst_n && fd_valid && fd_ready &&
                      fd_tag.symbol_start};
    if (busy_check != 0 && bench_rst_n && rst_n && dp_rst_n && start_taken_r[1] && !busy) begin
      $fatal(1, "o_busy low two clocks after the first carrier of symbol %0d was taken",
             in_field[in_pos - 1][3]);
    end
  end

  // driver with random valid
  task automatic offer(input int index);
    fd_valid <= 1'b1;
    fd_data.re <= 16'(in_re[index]);
    fd_data.im <= 16'(in_im[index]);
    fd_tag.carrier <= 13'(in_field[index][0]);
    fd_tag.symbol_start <= in_field[index][1][0];
    fd_tag.frame_start <= in_field[index][2][0];
    fd_tag.symbol <= 8'(in_field[index][3] % 204);
    fd_tag.segment <= 4'(in_field[index][4]);
    fd_tag.kind <= zk_kind_e'(in_field[index][5]);
    fd_tag.layer <= zk_layer_e'(in_field[index][6]);
    fd_tag.epoch <= 4'(in_field[index][7]);
    fd_tag.impulse <= in_field[index][8][0];
    fd_tag.valid <= in_field[index][9][0];
    fd_exp <= 8'(in_field[index][10]);
  endtask

  always_ff @(posedge clk) begin
    if (!bench_rst_n) begin
      in_pos   <= 0;
      fd_valid <= 1'b0;
    end else if (in_reset) begin
      in_pos <= restart_index;
      offer(restart_index);
    end else begin
      if (fd_valid && fd_ready) in_pos <= in_pos + 1;
      if (!fd_valid || fd_ready) begin
        automatic int next = in_pos + ((fd_valid && fd_ready) ? 1 : 0);
        if (next < in_count && !(wait_idle != 0 && !reset_done && next >= reset_at) &&
            !(job_open && in_field[next][1] != 0) && gap_left == 0 &&
            !(start_gap != 0 && fd_valid && fd_ready && fd_tag.symbol_start) && ($urandom_range(
                99
            ) < valid_pct))
          offer(next);
        else fd_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) cell_ready <= ($urandom_range(99) < ready_pct);

  // with +mode_scramble i_mode is right only while a symbol's first carrier is offered
  always_ff @(posedge clk) mode_noise <= 2'($urandom_range(3));
  assign dut_mode = (mode_scramble == 0 || (fd_valid && fd_tag.symbol_start)) ? mode :
      zk_mode_e'(mode_noise);

  // A symbol whose start takes a job is followed by the next symbol only after the report, so
  // every job reports before the next start and its shift applies from the next output symbol.
  logic job_open;
  logic capture_symbol[int];
  always_ff @(posedge clk) begin
    if (!bench_rst_n || in_reset) begin
      job_open <= 1'b0;
    end else if (fd_valid && fd_ready && fd_tag.symbol_start) begin
      if (capture_symbol.exists(in_field[in_pos][3])) job_open <= 1'b1;
    end else if (path_valid || (prof_valid && prof_ready && prof_last &&
                                job_reported[job_index] == 0)) begin
      job_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!bench_rst_n) threshold <= 16'(sym_threshold[0]);
    else if (fd_valid && fd_ready && fd_tag.symbol_start) begin
      threshold <= 16'(sym_threshold[in_field[in_pos][3]]);
    end
  end

  // zk_fft's side of the IFFT job, with random ready and valid
  int job_index;
  int job_point;
  int result_point;
  int job_phase;
  int jobs_reported;
  // with +reset_job_point=K the planned reset falls once K points of the job of the symbol before
  // the restart symbol were taken, and that job is dropped
  int reset_job_point;
  int dropped_reports = 0;
  logic send_reset_due;
  assign send_reset_due = job_index < job_count && job_phase == 0 && job_point == reset_job_point &&
      job_symbol[job_index] == in_field[restart_index][3] - 1;

  always_ff @(posedge clk) begin
    if (!bench_rst_n || !rst_n || !dp_rst_n) begin
      if (bench_rst_n && reset_job_point >= 0 && (job_point != 0 || job_phase != 0)) begin
        job_index <= job_index + 1;
        dropped_reports <= dropped_reports + job_reported[job_index];
      end else if (bench_rst_n && (job_point != 0 || job_phase != 0)) begin
        $fatal(1, "reset while job %0d was past its capture", job_index);
      end
      job_point <= 0;
      result_point <= 0;
      job_phase <= 0;
      job_ready <= 1'b0;
      prof_valid <= 1'b0;
      if (!bench_rst_n) begin
        job_index <= 0;
        jobs_reported <= 0;
      end
    end else begin
      job_ready <= (job_phase == 0) && ($urandom_range(99) < 70);
      if (job_valid && job_phase != 0) $fatal(1, "job point before the report of job %0d", job_index);
      if (job_valid && job_ready && job_phase == 0) begin
        if (job_index >= job_count) $fatal(1, "job beyond the %0d expected", job_count);
        if (job_narrow != job_narrow_exp[job_index][0]) begin
          $fatal(1, "job %0d: o_job_narrow %0d", job_index, job_narrow);
        end
        if (int'(job_data.re) != job_x_re[job_index][job_point] ||
            int'(job_data.im) != job_x_im[job_index][job_point]) begin
          $fatal(1, "job %0d point %0d: (%0d, %0d), model (%0d, %0d)", job_index, job_point,
                 int'(job_data.re), int'(job_data.im), job_x_re[job_index][job_point],
                 job_x_im[job_index][job_point]);
        end
        job_point <= job_point + 1;
        if (job_point == job_size[job_index] - 1) begin
          job_phase <= 1;
          job_ready <= 1'b0;
        end
      end
      if (job_phase == 1 && (!prof_valid || prof_ready)) begin
        if (prof_valid && prof_last) begin
          prof_valid <= 1'b0;
          if (job_reported[job_index] != 0) begin
            job_phase <= 2;
          end else begin
            // an empty profile makes no report, and the engine is idle again
            job_phase <= 0;
            job_point <= 0;
            result_point <= 0;
            job_index <= job_index + 1;
          end
        end else begin
          automatic int next = result_point + ((prof_valid && prof_ready) ? 1 : 0);
          result_point <= next;
          if ($urandom_range(99) < 80) begin
            prof_valid <= 1'b1;
            prof_data.re <= 16'(job_z_re[job_index][next]);
            prof_data.im <= 16'(job_z_im[job_index][next]);
            prof_last <= (next == job_size[job_index] - 1);
            prof_exp <= 8'(job_exp[job_index]);
          end else begin
            prof_valid <= 1'b0;
          end
        end
      end
      if (path_valid) begin
        if (job_phase != 2) $fatal(1, "path report without a finished job");
        if ($signed(first_path) != 13'(job_first[job_index]) ||
            $signed(last_path) != 13'(job_last[job_index])) begin
          $fatal(1, "job %0d report: first %0d last %0d, model %0d %0d", job_index,
                 $signed(first_path), $signed(last_path), job_first[job_index],
                 job_last[job_index]);
        end
        job_index <= job_index + 1;
        jobs_reported <= jobs_reported + 1;
        job_point <= 0;
        result_point <= 0;
        job_phase <= 0;
      end
    end
  end

  // channel estimates seen inside the equalizer, in output order
  int  h_pos;
  real sum_power;
  real sum_err_rtl;
  real sum_err_float;
  int  sdr_cells;
  always_ff @(posedge clk) begin
    if (!bench_rst_n) begin
      h_pos <= 0;
      sum_power <= 0.0;
      sum_err_rtl <= 0.0;
      sum_err_float <= 0.0;
      sdr_cells <= 0;
    end else if (in_reset) begin
      h_pos <= count_before;
    end else if (dut.u_equalize.valid_r[10] && dut.u_equalize.meta_r[1].out) begin
      if (h_pos >= (reset_done ? out_total : count_before)) begin
        $fatal(1, "more channel estimates than expected cells");
      end
      if (exp_valid[h_pos] != 0 && exp_impulse[h_pos] == 0 && exp_coherent[h_pos] != 0) begin
        automatic real er = real'(dut.u_equalize.h_r.re) - exp_ht_re[h_pos];
        automatic real ei = real'(dut.u_equalize.h_r.im) - exp_ht_im[h_pos];
        automatic real fr = exp_hf_re[h_pos] - exp_ht_re[h_pos];
        automatic real fi = exp_hf_im[h_pos] - exp_ht_im[h_pos];
        sum_power <= sum_power + exp_ht_re[h_pos] ** 2 + exp_ht_im[h_pos] ** 2;
        sum_err_rtl <= sum_err_rtl + er * er + ei * ei;
        sum_err_float <= sum_err_float + fr * fr + fi * fi;
        sdr_cells <= sdr_cells + 1;
      end
      h_pos <= h_pos + 1;
    end
  end

  // cell checker
  int out_pos;
  int worst;
  int checked_points;
  int exact_cells;
  int dqpsk_cells;
  int csi_zero_fade;
  int csi_zero_est_fade;
  int csi_zero_impulse;
  int cells_before_reset;
  longint csi_sum;
  int csi_cells;
  longint near_csi_sum;
  int near_cells;
  int clear_last;
  int fade_first;
  int fade_last;
  int fade_csi_drop;
  longint faded_csi_sum;
  int faded_cells;
  longint clear_csi_sum;
  int clear_cells;
  always_ff @(posedge clk) begin
    if (!bench_rst_n) begin
      out_pos <= 0;
      worst <= 0;
      checked_points <= 0;
      exact_cells <= 0;
      dqpsk_cells <= 0;
      csi_zero_fade <= 0;
      csi_zero_est_fade <= 0;
      csi_zero_impulse <= 0;
      cells_before_reset <= 0;
      csi_sum <= 0;
      csi_cells <= 0;
      near_csi_sum <= 0;
      near_cells <= 0;
      faded_csi_sum <= 0;
      faded_cells <= 0;
      clear_csi_sum <= 0;
      clear_cells <= 0;
    end else if (in_reset) begin
      if (!reset_done && out_pos < count_before) cells_before_reset <= out_pos;
      out_pos <= count_before;
    end else if (cell_valid && cell_ready) begin
      if (out_pos >= (reset_done ? out_total : count_before)) begin
        $fatal(1, "unexpected cell %0d", out_pos);
      end
      if (cell_tag.carrier != 13'(exp_index[out_pos]) || cell_tag.segment != 4'(exp_segment[out_pos])
          || cell_tag.layer != zk_layer_e'(exp_layer[out_pos])
          || cell_tag.symbol != 8'(exp_symbol[out_pos])
          || cell_tag.symbol_start != exp_first[out_pos][0]
          || cell_tag.frame_start != (exp_first[out_pos] != 0 && exp_symbol[out_pos] == 0)
          || cell_tag.kind != KIND_DATA || cell_tag.impulse != exp_impulse[out_pos][0]
          || cell_tag.valid != exp_valid[out_pos][0]) begin
        $fatal(
            1,
            "cell %0d tag: carrier %0d segment %0d layer %0d symbol %0d start %0d valid %0d, want %0d %0d %0d %0d %0d %0d",
            out_pos, cell_tag.carrier, cell_tag.segment, cell_tag.layer, cell_tag.symbol,
            cell_tag.symbol_start, cell_tag.valid, exp_index[out_pos], exp_segment[out_pos],
            exp_layer[out_pos], exp_symbol[out_pos], exp_first[out_pos], exp_valid[out_pos]);
      end
      if ((exp_valid[out_pos] == 0 || exp_impulse[out_pos] != 0) && cell_data.csi != '0) begin
        $fatal(1, "cell %0d: CSI %0d on an invalid or impulse symbol", out_pos, cell_data.csi);
      end
      if (exp_impulse[out_pos] != 0) csi_zero_impulse <= csi_zero_impulse + 1;

      // bit-true cell of the chapter, on every cell of a valid symbol
      if (exp_valid[out_pos] != 0) begin
        if (int'(cell_data.i) != exp_cell_i[out_pos] || int'(cell_data.q) != exp_cell_q[out_pos]
            || int'(cell_data.csi) != exp_csi[out_pos]) begin
          $fatal(1, "cell %0d (%s): (%0d, %0d) CSI %0d, bit-true model (%0d, %0d) CSI %0d",
                 out_pos, exp_coherent[out_pos] != 0 ? "coherent" : "differential",
                 int'(cell_data.i), int'(cell_data.q), int'(cell_data.csi), exp_cell_i[out_pos],
                 exp_cell_q[out_pos], exp_csi[out_pos]);
        end
        exact_cells <= exact_cells + 1;
        if (exp_coherent[out_pos] == 0) dqpsk_cells <= dqpsk_cells + 1;
      end

      // CSI scale of coherent cells, and of those near the mean true channel power
      if (exp_valid[out_pos] != 0 && exp_impulse[out_pos] == 0 && exp_coherent[out_pos] != 0) begin
        csi_sum <= csi_sum + longint'(cell_data.csi);
        csi_cells <= csi_cells + 1;
        if (exp_near[out_pos] != 0) begin
          near_csi_sum <= near_csi_sum + longint'(cell_data.csi);
          near_cells <= near_cells + 1;
        end
        // symbols inside a flat fade, and clear ones whose pilots all precede it
        if (exp_symbol[out_pos] >= fade_first && exp_symbol[out_pos] <= fade_last) begin
          faded_csi_sum <= faded_csi_sum + longint'(cell_data.csi);
          faded_cells <= faded_cells + 1;
        end else if (exp_symbol[out_pos] <= clear_last) begin
          clear_csi_sum <= clear_csi_sum + longint'(cell_data.csi);
          clear_cells <= clear_cells + 1;
        end
      end

      // deep fade of the double-precision estimate
      if (exp_valid[out_pos] != 0 && exp_coherent[out_pos] != 0 && exp_est_fade[out_pos] != 0) begin
        if (cell_data.csi != '0) begin
          $fatal(1, "cell %0d: CSI %0d where the estimate is in a deep fade", out_pos,
                 cell_data.csi);
        end
        csi_zero_est_fade <= csi_zero_est_fade + 1;
      end

      // transmitted points and true deep fades at high C/N
      if (exp_valid[out_pos] != 0 && exp_impulse[out_pos] == 0 && exp_coherent[out_pos] != 0
          && tolerance >= 0) begin
        if (exp_fade[out_pos] != 0) begin
          if (cell_data.csi != '0) begin
            $fatal(1, "cell %0d: CSI %0d in a deep fade", out_pos, cell_data.csi);
          end
          csi_zero_fade <= csi_zero_fade + 1;
        end else begin
          automatic int di = int'(cell_data.i) - exp_i[out_pos];
          automatic int dq = int'(cell_data.q) - exp_q[out_pos];
          automatic int da = di < 0 ? -di : di;
          automatic int db = dq < 0 ? -dq : dq;
          automatic int d = da > db ? da : db;
          if (d > tolerance && exp_ht_re[out_pos] * exp_ht_re[out_pos] +
              exp_ht_im[out_pos] * exp_ht_im[out_pos] >= POINT_MIN_POWER) begin
            $fatal(1, "cell %0d: (%0d, %0d) csi %0d, transmitted (%0d, %0d)", out_pos,
                   int'(cell_data.i), int'(cell_data.q), int'(cell_data.csi), exp_i[out_pos],
                   exp_q[out_pos]);
          end
          if (d > worst) worst <= d;
          checked_points <= checked_points + 1;
        end
      end
      out_pos <= out_pos + 1;
    end
  end

  initial begin
    real sdr_rtl;
    real sdr_float;
    if (!$value$plusargs("valid_pct=%d", valid_pct)) valid_pct = 80;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 80;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 400000;
    if (!$value$plusargs("min_est_fades=%d", min_est_fades)) min_est_fades = 0;
    if (!$value$plusargs("min_wide=%d", min_wide)) min_wide = 0;
    if (!$value$plusargs("clear_last=%d", clear_last)) clear_last = -1;
    if (!$value$plusargs("fade_first=%d", fade_first)) fade_first = -1;
    if (!$value$plusargs("fade_last=%d", fade_last)) fade_last = -1;
    if (!$value$plusargs("fade_csi_drop=%d", fade_csi_drop)) fade_csi_drop = 0;
    mode_scramble = $test$plusargs("mode_scramble");
    csi_scale = !$test$plusargs("no_csi_scale");
    sdr_target = $test$plusargs("sdr_target");
    busy_check = $test$plusargs("busy_check");
    if (!$value$plusargs("start_gap=%d", start_gap)) start_gap = 0;
    if (!$value$plusargs("reset_job_point=%d", reset_job_point)) reset_job_point = -1;
    load_files();
    for (int j = 0; j < job_count; j++) capture_symbol[job_symbol[j]] = 1'b1;
    bench_rst_n = 1'b0;
    repeat (5) @(posedge clk);
    bench_rst_n <= 1'b1;
    fork
      begin
        wait (reset_kind == 0 || reset_done);
        wait (out_pos == (reset_kind == 0 ? count_before : out_total));
        wait (!busy);
        repeat (50) @(posedge clk);
      end
      begin
        repeat (cycles) @(posedge clk);
        $fatal(1, "watchdog: %0d of %0d cells after %0d cycles", out_pos, out_total, cycles);
      end
    join_any
    if (cell_valid) $fatal(1, "cells beyond the expected %0d", out_total);
    if (job_index != job_count) $fatal(1, "%0d of %0d jobs done", job_index, job_count);
    begin
      automatic int want = -dropped_reports;
      for (int j = 0; j < job_count; j++) want += job_reported[j];
      if (jobs_reported != want) $fatal(1, "%0d path reports, %0d expected", jobs_reported, want);
    end
    $display("jobs %0d, path reports %0d, each equal to the model's first and last path",
             job_count, jobs_reported);
    if (reset_kind != 0) begin
      if (reset_job_point >= 0) begin
        $display("reset i_dp_rst_n after %0d points of a job, %0d of %0d cells before it, %0d after",
                 reset_job_point, cells_before_reset, count_before, count_after);
      end else begin
        $display("reset %s after %0d carriers, %0d of %0d cells before it, %0d after",
                 reset_kind == 1 ? "i_rst_n" : "i_dp_rst_n", reset_at, cells_before_reset,
                 count_before, count_after);
      end
    end
    $display(
        "cells %0d, bit-true %0d (differential %0d), points checked %0d, worst distance %0d LSB",
        out_total, exact_cells, dqpsk_cells, checked_points, worst);
    $display("CSI 0: true fade %0d, estimate fade %0d, impulse %0d", csi_zero_fade,
             csi_zero_est_fade, csi_zero_impulse);
    if (csi_zero_est_fade < min_est_fades) begin
      $fatal(1, "only %0d cells with a faded estimate, %0d wanted", csi_zero_est_fade,
             min_est_fades);
    end
    if (wide_cells < min_wide) begin
      $fatal(1, "%0d cells with |H|^2 of 2^25 or more, %0d wanted", wide_cells, min_wide);
    end
    if (csi_cells > 0) begin
      automatic real mean_all = real'(csi_sum) / real'(csi_cells);
      automatic real mean_near = near_cells > 0 ? real'(near_csi_sum) / real'(near_cells) : 0.0;
      $display("mean CSI of %0d coherent cells %0.2f, of %0d cells near the mean channel power %0.2f",
               csi_cells, mean_all, near_cells, mean_near);
      // a coherent test without cells near the mean cannot show the scale, so it fails
      if (csi_scale == 0) begin
        $display("CSI scale not checked: the unshifted filter drops the far echo from the estimate");
      end else begin
        if (near_cells < MIN_NEAR_CELLS) begin
          $fatal(1, "only %0d cells near the mean channel power", near_cells);
        end
        if (mean_near < real'(CSI_AVERAGE) - 0.5 || mean_near > real'(CSI_AVERAGE) + 0.5) begin
          $fatal(1, "mean CSI %0.2f near the mean channel power, %0d wanted", mean_near,
                 CSI_AVERAGE);
        end
      end
    end
    if (fade_first >= 0) begin
      automatic real mean_clear;
      automatic real mean_faded;
      if (faded_cells == 0 || clear_cells == 0) begin
        $fatal(1, "flat fade: %0d faded and %0d clear cells", faded_cells, clear_cells);
      end
      mean_clear = real'(clear_csi_sum) / real'(clear_cells);
      mean_faded = real'(faded_csi_sum) / real'(faded_cells);
      $display("flat fade: mean CSI %0.2f on %0d clear cells, %0.2f on %0d faded cells", mean_clear,
               clear_cells, mean_faded, faded_cells);
      if (mean_clear - mean_faded < real'(fade_csi_drop)) begin
        $fatal(1, "faded cells only %0.2f CSI below clear ones, %0d wanted",
               mean_clear - mean_faded, fade_csi_drop);
      end
    end
    if (wide_cells > 0) $display("cells with |H|^2 of 2^25 or more: %0d", wide_cells);
    if (sdr_cells > 0) begin
      sdr_rtl   = 10.0 * $log10(sum_power / sum_err_rtl);
      sdr_float = 10.0 * $log10(sum_power / sum_err_float);
      $display("SDR over %0d cells: RTL %0.2f dB, double-precision estimator %0.2f dB", sdr_cells,
               sdr_rtl, sdr_float);
      if (sdr_target != 0 && sdr_rtl < sdr_float - 1.0) begin
        $fatal(1, "SDR more than 1 dB below the model");
      end
    end
    $display("TEST PASSED");
    $finish;
  end

  // cover points
  zk_reset_cover u_reset_cover (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_dp_rst_n(dp_rst_n),
      .i_traffic (fd_valid)
  );

endmodule
