  // every transfer between units, and the loop words at every input strobe,
  // written for dv/tb/zk_demod/boundary.py to replay and compare

  bit boundary_on = 1'b0;
  int boundary_fd[string];
  longint recovered_samples = 0;

  localparam string BOUNDARY_FILES[11] = '{
      "words",
      "paths",
      "td",
      "fft",
      "pilot",
      "chest",
      "fdi",
      "tdi",
      "llr",
      "vit",
      "rs"
  };

  task automatic boundary_open();
    foreach (BOUNDARY_FILES[k]) begin
      boundary_fd[BOUNDARY_FILES[k]] = $fopen({"rtl_", BOUNDARY_FILES[k], ".txt"}, "w");
      if (boundary_fd[BOUNDARY_FILES[k]] == 0)
        $fatal(1, "cannot open rtl_%s.txt", BOUNDARY_FILES[k]);
    end
    boundary_on = 1'b1;
  endtask

  task automatic boundary_close();
    boundary_on = 1'b0;
    foreach (boundary_fd[name]) $fclose(boundary_fd[name]);
  endtask

  // the model's comparison, run on what was written; its report goes to the log
  task automatic boundary_compare();
    int fd, status;
    string command;
    boundary_close();
    fd = $fopen("boundary_cmd.txt", "r");
    if (fd == 0) $fatal(1, "cannot open boundary_cmd.txt");
    if ($fgets(command, fd) == 0) $fatal(1, "boundary_cmd.txt is empty");
    $fclose(fd);
    $fflush();
    status = $system(command);
    if (status != 0) $fatal(1, "unit boundaries differ from the bit-true chain (exit %0d)", status);
    $display("every unit boundary compared equal to the bit-true chain");
  endtask

  // one line of decimal values
  task automatic put(input string name, input int values[$]);
    string line;
    line = "";
    foreach (values[k]) line = {line, k == 0 ? "" : " ", $sformatf("%0d", values[k])};
    $fwrite(boundary_fd[name], "%s\n", line);
  endtask

  always @(posedge clk) begin
    if (boundary_on && rst_n) begin
      // words in use at each input strobe, and path reports by recovered sample
      if (bb_valid && dut.dp_rst_n) put("words", '{int'(dut.cfo), int'(dut.sfo)});
      if (dut.path_valid)
        put("paths", '{int'(recovered_samples), int'($signed(dut.first_path)),
                       int'($signed(dut.last_path)), int'(dut.job_narrow)});
      if (dut.sample_strobe) recovered_samples <= recovered_samples + 1;

      if (dut.td_valid)
        put("td", '{int'($signed(dut.td_data.i)), int'($signed(dut.td_data.q)),
                    int'(dut.td_tag.symbol_start), int'(dut.td_tag.impulse),
                    int'($signed(dut.td_tag.window_move))});
      if (dut.fft_valid && dut.fft_ready)
        put("fft", '{int'(dut.fft_tag.carrier), int'($signed(dut.fft_data.re)),
                     int'($signed(dut.fft_data.im)), int'($signed(dut.fft_exp)),
                     int'(dut.fft_tag.impulse), int'($signed(dut.fft_move))});
      if (dut.pilot_valid && dut.pilot_ready)
        put("pilot", '{int'(dut.pilot_tag.symbol), int'(dut.pilot_tag.carrier),
                       int'($signed(dut.pilot_data.re)), int'($signed(dut.pilot_data.im)),
                       int'(dut.pilot_tag.kind), int'(dut.pilot_tag.segment),
                       int'(dut.pilot_tag.layer), int'(dut.pilot_tag.frame_start),
                       int'(dut.pilot_tag.impulse), int'($signed(dut.pilot_exp)),
                       int'(dut.pilot_tag.epoch)});
      if (dut.cell_valid && dut.cell_ready)
        put("chest", '{int'(dut.cell_tag.symbol), int'(dut.cell_tag.carrier),
                       int'(dut.cell_tag.segment), int'(dut.cell_tag.layer),
                       int'(dut.cell_tag.frame_start), int'(dut.cell_tag.epoch),
                       int'(dut.cell_tag.impulse), int'(dut.cell_tag.valid),
                       int'($signed(dut.cell_data.i)), int'($signed(dut.cell_data.q)),
                       int'(dut.cell_data.csi)});
      if (dut.fdi_valid && dut.fdi_ready)
        put("fdi", '{int'(dut.fdi_tag.symbol), int'(dut.fdi_tag.carrier),
                     int'(dut.fdi_tag.segment), int'(dut.fdi_tag.layer),
                     int'(dut.fdi_tag.frame_start), int'(dut.fdi_tag.epoch),
                     int'(dut.fdi_tag.impulse), int'(dut.fdi_tag.valid),
                     int'($signed(dut.fdi_data.i)), int'($signed(dut.fdi_data.q)),
                     int'(dut.fdi_data.csi)});
      if (dut.tdi_valid && dut.tdi_ready)
        put("tdi", '{int'(dut.tdi_tag.layer), int'(dut.tdi_tag.frame_start),
                     int'(dut.tdi_tag.epoch), int'(dut.tdi_tag.valid),
                     int'($signed(dut.tdi_data.i)), int'($signed(dut.tdi_data.q)),
                     int'(dut.tdi_data.csi)});
      if (dut.llr_valid && dut.llr_ready)
        put("llr", '{int'(dut.llr_tag.layer), int'(dut.llr_tag.frame_start),
                     int'(dut.llr_tag.epoch), int'(dut.llr_tag.valid),
                     int'($signed(dut.llr_data.g1)), int'($signed(dut.llr_data.g2))});
      if (dut.byte_valid && dut.byte_ready)
        put("vit", '{int'(dut.byte_tag.layer), int'(dut.byte_data), int'(dut.byte_tag.frame_start),
                     int'(dut.byte_tag.epoch), int'(dut.byte_tag.valid)});
      if (dut.pkt_valid && dut.pkt_ready)
        put("rs", '{int'(dut.pkt_tag.layer), int'(dut.pkt_data), int'(dut.pkt_tag.packet_start),
                    int'(dut.pkt_tag.packet_end), int'(dut.pkt_tag.frame_start),
                    int'(dut.pkt_tag.epoch), int'(dut.pkt_tag.error)});
    end
  end
