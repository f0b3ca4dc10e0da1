  // MER of layers A and B from the model, unsigned 8.8 dB as in MER_A..C
  localparam int MER_TOLERANCE = 128;
  localparam int BROADCAST_MER_SYMBOLS = 40;
  int layer_mer_model[2];

  task automatic layer_read_mer();
    int fd, n;
    fd = $fopen("mer.txt", "r");
    if (fd == 0) $fatal(1, "cannot open mer.txt");
    n = $fscanf(fd, "%d %d", layer_mer_model[0], layer_mer_model[1]);
    if (n != 2) $fatal(1, "mer.txt: %0d fields", n);
    $fclose(fd);
  endtask

  // a MER outside the tolerance is listed and failed at the end, so that the
  // TS is still compared
  task automatic layer_check_mer(input string when);
    logic [31:0] data;
    int seen;
    for (int l = 0; l < 2; l++) begin
      apb.read_ok(ADDR_MER_A + 16'(4 * l), data);
      seen = int'(data[15:0]);
      $display("%s, symbol %0d: MER_%s 0x%04h (%.2f dB), model %.2f dB", when, symbol_now(),
               l == 0 ? "A" : "B", data[15:0], real'(seen) / 256.0,
               real'(layer_mer_model[l]) / 256.0);
      if (seen - layer_mer_model[l] > MER_TOLERANCE || layer_mer_model[l] - seen > MER_TOLERANCE)
      begin
        $display("MER_%s differs from the model's by more than 0.5 dB", l == 0 ? "A" : "B");
        deferred++;
      end
    end
  endtask

  // forced parameters and frame timing, MER read once every layer has been
  // measured a few times and again after the compared packets
  task automatic test_broadcast();
    logic [31:0] status;
    int read_at;
    layer_read_mer();
    slot_check = 1'b1;
    sink.ready_percent = 80;
    hier_release(1'b1);
    wait_locks(40);
    commit_frame(1'b1);
    read_at = symbol_now() + BROADCAST_MER_SYMBOLS;
    while (symbol_now() < read_at) begin
      repeat (20000) @(negedge clk);
      poll_status(status);
    end
    layer_check_mer("after the commit");
    hier_stream(0);
    layer_check_mer("after the compared packets");
  endtask

  task automatic test_layers();
    if (test_name == "hier_broadcast") test_broadcast();
    else test_hier_switch();
  endtask
