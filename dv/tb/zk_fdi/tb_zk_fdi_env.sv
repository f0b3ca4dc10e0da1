module tb_zk_fdi_env
  import zk_pkg::*;
#(
    parameter string NAME     = "large",
    parameter int    SEGMENTS = zk_build_pkg::SEGMENTS
) (
    input logic i_clk,
    input logic i_selected
);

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
  zk_tag_t out_tag;
  zk_mode_e drive_mode;
  zk_param_set_t drive_sets[2];
  zk_tbus_req_t tbus_req;
  zk_tbus_rsp_t tbus_rsp;
  logic [15:0] mer[LAYERS_MAX];

  zk_fdi #(
      .SEGMENTS(SEGMENTS)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_dp_rst_n  (dp_rst_n),
      .i_test_mode (1'b0),
      .i_in_valid  (in_valid),
      .o_in_ready  (in_ready),
      .i_in_data   (in_data),
      .i_in_tag    (in_tag),
      .o_out_valid (out_valid),
      .i_out_ready (out_ready),
      .o_out_data  (out_data),
      .o_out_tag   (out_tag),
      .o_mer       (mer),
      .i_mode      (drive_mode),
      .i_param_sets(drive_sets),
      .i_tbus_req  (tbus_req),
      .o_tbus_rsp  (tbus_rsp)
  );

  // expected cells, one phase per datapath reset
  typedef struct {
    zk_cell_t data;
    zk_tag_t  tag;
  } expect_t;

  expect_t expect_cells[$];
  int phase_end[$];
  int expect_mer[LAYERS_MAX];
  bit mer_expected;
  int expect_index;
  int phase;
  int checked_cells;
  int checked_invalid;
  int skipped_cells;
  longint cycle;
  longint first_out_cycle;
  longint last_out_cycle;

  int in_valid_percent;
  int out_ready_percent;
  int max_clocks_per_100_cells;
  int watchdog_cycles;

  // table accesses run beside the stream, one at a time
  typedef struct {
    bit write;
    int index;
    int wdata;
    bit err;
    int rdata;
  } table_op_t;

  table_op_t table_q[$];
  int table_checked;
  int table_wait;

  task automatic load_expected();
    int fd;
    string kind;
    int data;
    int ss;
    int fs;
    int symbol;
    int carrier;
    int segment;
    int layer;
    int epoch;
    int impulse;
    int valid;
    int count;
    fd = $fopen("exp.txt", "r");
    if (fd == 0) $fatal(1, "%s: cannot open exp.txt", NAME);
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%s", kind);
      if (count != 1) break;
      if (kind == "X") begin
        phase_end.push_back(expect_cells.size());
      end else if (kind == "E") begin
        count = $fscanf(fd, "%d %d %d", expect_mer[0], expect_mer[1], expect_mer[2]);
        if (count != 3) $fatal(1, "%s: bad MER line", NAME);
        mer_expected = 1;
      end else if (kind == "O") begin
        expect_t e;
        count = $fscanf(
            fd,
            "%h %d %d %d %d %d %d %d %d %d",
            data,
            ss,
            fs,
            symbol,
            carrier,
            segment,
            layer,
            epoch,
            impulse,
            valid
        );
        if (count != 10) $fatal(1, "%s: bad expected line", NAME);
        e.data = zk_cell_t'(data);
        e.tag = '{
            symbol_start: ss[0],
            frame_start: fs[0],
            frame: FRAME_W'(epoch),
            symbol: SYMBOL_W'(symbol),
            carrier: CARRIER_W'(carrier),
            segment: SEGMENT_W'(segment),
            kind: KIND_DATA,
            layer: zk_layer_e'(layer),
            epoch: EPOCH_W'(epoch),
            impulse: impulse[0],
            valid: valid[0]
        };
        expect_cells.push_back(e);
      end else begin
        $fatal(1, "%s: unknown expected line %s", NAME, kind);
      end
    end
    phase_end.push_back(expect_cells.size());
    $fclose(fd);
  endtask

  // output checker
  bit in_reset;
  always @(posedge i_clk) begin
    if (i_selected) begin
      cycle <= cycle + 1;
      if (!rst_n || !dp_rst_n) begin
        if (out_valid) $fatal(1, "%s: output valid during reset", NAME);
        if (in_ready) $fatal(1, "%s: input ready during reset", NAME);
        if (!in_reset) begin
          // cells of the interrupted phase that never left are dropped
          skipped_cells += phase_end[phase] - expect_index;
          expect_index = phase_end[phase];
          phase++;
        end
        in_reset = 1;
      end else begin
        in_reset = 0;
        if (out_valid && out_ready) begin
          expect_t e;
          if (expect_index >= phase_end[phase])
            $fatal(1, "%s: unexpected output cell, tag %p", NAME, out_tag);
          e = expect_cells[expect_index];
          if (out_tag !== e.tag)
            $fatal(
                1,
                "%s: cell %0d tag %p expected %p, data %h expected %h",
                NAME,
                expect_index,
                out_tag,
                e.tag,
                out_data,
                e.data
            );
          if (out_data !== e.data)
            $fatal(
                1,
                "%s: cell %0d (carrier %0d) data %h expected %h",
                NAME,
                expect_index,
                e.tag.carrier,
                out_data,
                e.data
            );
          if (checked_cells == 0) first_out_cycle = cycle;
          last_out_cycle = cycle;
          expect_index++;
          checked_cells++;
          if (!e.tag.valid) checked_invalid++;
        end
      end
      out_ready <= $urandom_range(99, 0) < 32'(out_ready_percent);
    end
  end

  // table bus, one access at a time beside the stream
  table_op_t table_op;
  bit ack_seen;
  always @(posedge i_clk) begin
    if (i_selected) begin
      if (rst_n && tbus_rsp.ack && !tbus_req.valid) $fatal(1, "%s: ack without a request", NAME);
      if (ack_seen && tbus_rsp.ack) $fatal(1, "%s: ack longer than one cycle", NAME);
      ack_seen <= 1'b0;
      if (tbus_req.valid) begin
        table_wait <= table_wait + 1;
        if (table_wait > 65536) $fatal(1, "%s: table bus no ack", NAME);
        if (tbus_rsp.ack) begin
          if (tbus_rsp.err !== table_op.err)
            $fatal(
                1,
                "%s: table %s index %0h err %b expected %b",
                NAME,
                table_op.write ? "write" : "read",
                table_op.index,
                tbus_rsp.err,
                table_op.err
            );
          if (!table_op.write && !table_op.err && tbus_rsp.rdata !== 32'(table_op.rdata))
            $fatal(
                1,
                "%s: table read index %0h data %0h expected %0h",
                NAME,
                table_op.index,
                tbus_rsp.rdata,
                table_op.rdata
            );
          tbus_req <= '0;
          ack_seen <= 1'b1;
          table_checked <= table_checked + 1;
        end
      end else if (!ack_seen && table_q.size() != 0 && (rst_n || full_release)) begin
        table_op = table_q.pop_front();
        table_wait <= 0;
        tbus_req <= '{
            valid: 1'b1,
            write: table_op.write,
            table_id: TABLE_CARRIER_RAND,
            index: 16'(table_op.index),
            wdata: 32'(table_op.wdata)
        };
      end
    end
  end

  // evaluated where it is used, because table_q changes inside the driver's step
  function automatic bit table_pending();
    return tbus_req.valid || ack_seen || table_q.size() != 0;
  endfunction

  // stimulus items in file order
  typedef enum {
    ITEM_CELL,
    ITEM_TABLE,
    ITEM_JOIN,
    ITEM_RELEASE,
    ITEM_PARAM,
    ITEM_MODE,
    ITEM_RESET,
    ITEM_FULL_RESET,
    ITEM_GAP,
    ITEM_DRAIN
  } item_kind_e;

  typedef struct {
    item_kind_e    kind;
    zk_cell_t      data;
    zk_tag_t       tag;
    table_op_t     op;
    int            slot;
    zk_param_set_t set;
    zk_mode_e      mode;
    int            cycles;
  } item_t;

  item_t items[$];
  int wait_cycles;
  bit reset_active;
  bit full_reset_active;
  bit full_release;

  // true in the cycle whose closing edge ends i_rst_n, seen alike by every block
  assign full_release = full_reset_active && wait_cycles == 1;
  bit force_next;

  // driver, an item is taken only once the previous cell has been accepted
  always @(posedge i_clk) begin
    if (i_selected && (rst_n || full_reset_active)) begin
      bit busy;
      busy = in_valid && !in_ready;
      if (in_valid && in_ready) in_valid <= 1'b0;
      if (wait_cycles > 0) begin
        wait_cycles <= wait_cycles - 1;
        if (wait_cycles == 1 && reset_active) begin
          dp_rst_n <= 1'b1;
          reset_active <= 1'b0;
        end
        // the datapath reset stays until the next release item
        if (full_release) begin
          rst_n <= 1'b1;
          full_reset_active <= 1'b0;
        end
      end
      if (!busy && (wait_cycles == 0 || (wait_cycles == 1 && reset_active))) begin
        bit done;
        done = 0;
        while (!done && items.size() != 0) begin
          item_t item;
          item = items[0];
          case (item.kind)
            ITEM_CELL: begin
              // the first cell after a reset goes out in the first cycle
              if (force_next || (wait_cycles == 1 && reset_active) || $urandom_range(
                      99, 0
                  ) < 32'(in_valid_percent)) begin
                in_valid <= 1'b1;
                in_data  <= item.data;
                in_tag   <= item.tag;
                void'(items.pop_front());
                force_next <= 1'b0;
              end
              done = 1;
            end
            ITEM_TABLE: begin
              table_q.push_back(item.op);
              void'(items.pop_front());
            end
            ITEM_JOIN: begin
              if (table_pending()) done = 1;
              else void'(items.pop_front());
            end
            ITEM_RELEASE: begin
              dp_rst_n <= 1'b1;
              void'(items.pop_front());
              done = 1;
            end
            ITEM_PARAM: begin
              drive_sets[item.slot] <= item.set;
              void'(items.pop_front());
            end
            ITEM_MODE: begin
              drive_mode <= item.mode;
              void'(items.pop_front());
            end
            ITEM_RESET: begin
              dp_rst_n <= 1'b0;
              reset_active <= 1'b1;
              wait_cycles <= item.cycles;
              force_next <= 1'b1;
              void'(items.pop_front());
              done = 1;
            end
            ITEM_FULL_RESET: begin
              in_valid <= 1'b0;
              rst_n <= 1'b0;
              dp_rst_n <= 1'b0;
              full_reset_active <= 1'b1;
              wait_cycles <= item.cycles;
              void'(items.pop_front());
              // table accesses that follow start in the first cycle after the reset
              while (items.size() != 0 && items[0].kind == ITEM_TABLE) begin
                table_q.push_back(items[0].op);
                void'(items.pop_front());
              end
              done = 1;
            end
            ITEM_GAP: begin
              wait_cycles <= item.cycles;
              void'(items.pop_front());
              done = 1;
            end
            default: begin
              if (expect_index >= phase_end[phase]) void'(items.pop_front());
              done = 1;
            end
          endcase
        end
      end
    end
  end

  task automatic read_commands();
    int fd;
    string kind;
    int count;
    int a[16];
    fd = $fopen("in.txt", "r");
    if (fd == 0) $fatal(1, "%s: cannot open in.txt", NAME);
    while (!$feof(
        fd
    )) begin
      item_t item;
      count = $fscanf(fd, "%s", kind);
      if (count != 1) break;
      item = '{
          kind: ITEM_GAP,
          data: '0,
          tag: '0,
          op: '{0, 0, 0, 0, 0},
          slot: 0,
          set: '0,
          mode: MODE_1,
          cycles: 0
      };
      case (kind)
        "C": begin
          count = $fscanf(fd, "%h %d %d %d %d %d %d %d %d", a[0], a[1], a[2], a[3], a[4], a[5],
                          a[6], a[7], a[8]);
          if (count != 9) $fatal(1, "%s: bad cell line", NAME);
          item.kind = ITEM_CELL;
          item.data = zk_cell_t'(a[0]);
          item.tag = '{
              symbol_start: a[1][0],
              frame_start: a[2][0],
              frame: FRAME_W'(a[6]),
              symbol: SYMBOL_W'(a[3]),
              carrier: CARRIER_W'(a[4]),
              segment: SEGMENT_W'(a[5]),
              kind: KIND_DATA,
              layer: LAYER_A,
              epoch: EPOCH_W'(a[6]),
              impulse: a[7][0],
              valid: a[8][0]
          };
        end
        "T": begin
          count = $fscanf(fd, "%d %h %h %d %h", a[0], a[1], a[2], a[3], a[4]);
          if (count != 5) $fatal(1, "%s: bad table line", NAME);
          item.kind = ITEM_TABLE;
          item.op   = '{write: a[0][0], index: a[1], wdata: a[2], err: a[3][0], rdata: a[4]};
        end
        "J": item.kind = ITEM_JOIN;
        "U": item.kind = ITEM_RELEASE;
        "P": begin
          count = $fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              a[0],
              a[1],
              a[2],
              a[3],
              a[4],
              a[5],
              a[6],
              a[7],
              a[8],
              a[9],
              a[10],
              a[11],
              a[12],
              a[13]
          );
          if (count != 14) $fatal(1, "%s: bad parameter line", NAME);
          item.kind = ITEM_PARAM;
          item.slot = a[0];
          item.set.partial = a[1][0];
          // the receive choice is random, the grouping must not depend on it
          item.set.partial_rx = a[1][0] && 1'($urandom_range(1));
          for (int layer = 0; layer < 3; layer++) begin
            item.set.layer[layer].modulation = zk_mod_e'(a[2+4*layer]);
            item.set.layer[layer].rate = zk_rate_e'(a[3+4*layer]);
            item.set.layer[layer].interleave = 2'(a[4+4*layer]);
            item.set.layer[layer].segments = 4'(a[5+4*layer]);
          end
        end
        "M": begin
          count = $fscanf(fd, "%d", a[0]);
          if (count != 1) $fatal(1, "%s: bad mode line", NAME);
          item.kind = ITEM_MODE;
          item.mode = zk_mode_e'(a[0]);
        end
        "R": begin
          count = $fscanf(fd, "%d", a[0]);
          if (count != 1) $fatal(1, "%s: bad reset line", NAME);
          item.kind   = ITEM_RESET;
          item.cycles = a[0];
        end
        "F": begin
          count = $fscanf(fd, "%d", a[0]);
          if (count != 1) $fatal(1, "%s: bad full reset line", NAME);
          item.kind   = ITEM_FULL_RESET;
          item.cycles = a[0];
        end
        "G": begin
          count = $fscanf(fd, "%d", a[0]);
          if (count != 1) $fatal(1, "%s: bad gap line", NAME);
          item.kind   = ITEM_GAP;
          item.cycles = a[0];
        end
        "W": item.kind = ITEM_DRAIN;
        default: $fatal(1, "%s: unknown command %s", NAME, kind);
      endcase
      items.push_back(item);
    end
    $fclose(fd);
  endtask

  initial begin
    rst_n = 1'b0;
    dp_rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    in_tag = '0;
    out_ready = 1'b0;
    drive_mode = MODE_1;
    drive_sets[0] = '0;
    drive_sets[1] = '0;
    expect_index = 0;
    mer_expected = 0;
    phase = 0;
    checked_cells = 0;
    checked_invalid = 0;
    skipped_cells = 0;
    in_reset = 1;
    tbus_req = '0;
    table_checked = 0;
    ack_seen = 0;
    wait_cycles = 0;
    reset_active = 0;
    full_reset_active = 0;
    force_next = 0;
    @(posedge i_clk);
    if (i_selected) begin
      if (!$value$plusargs("in_valid=%d", in_valid_percent)) in_valid_percent = 100;
      if (!$value$plusargs("out_ready=%d", out_ready_percent)) out_ready_percent = 100;
      if (!$value$plusargs("max_clocks_per_100=%d", max_clocks_per_100_cells))
        max_clocks_per_100_cells = 0;
      load_expected();
      read_commands();
      // leading table accesses are queued now, and the first one is presented in the
      // first cycle out of reset
      while (items.size() != 0 && items[0].kind == ITEM_TABLE) begin
        table_q.push_back(items[0].op);
        void'(items.pop_front());
      end
      repeat (5) @(posedge i_clk);
      @(negedge i_clk);
      rst_n = 1'b1;
      if (table_q.size() != 0) begin
        table_op = table_q.pop_front();
        table_wait = 0;
        tbus_req = '{
            valid: 1'b1,
            write: table_op.write,
            table_id: TABLE_CARRIER_RAND,
            index: 16'(table_op.index),
            wdata: 32'(table_op.wdata)
        };
      end
      while (items.size() != 0 || in_valid || expect_index < phase_end[phase] || table_pending()) begin
        @(posedge i_clk);
      end
      // nothing more may come out
      repeat (500) @(posedge i_clk);
      if (phase != phase_end.size() - 1)
        $fatal(1, "%s: %0d resets expected, %0d seen", NAME, phase_end.size() - 1, phase);
      if (checked_cells == 0) $fatal(1, "%s: no cell checked", NAME);
      if (!mer_expected) $fatal(1, "%s: exp.txt holds no MER line", NAME);
      // a layer the model leaves open is not compared
      for (int layer = 0; layer < LAYERS_MAX; layer++) begin
        if (expect_mer[layer] >= 0 && 32'(mer[layer]) !== expect_mer[layer])
          $fatal(1, "%s: MER of layer %0d is %0d, expected %0d", NAME, layer, mer[layer],
                 expect_mer[layer]);
      end
      $display("%s: MER registers %0d %0d %0d", NAME, mer[0], mer[1], mer[2]);
      $display("%s: %0d cells checked (%0d invalid), %0d dropped by resets, %0d table accesses",
               NAME, checked_cells, checked_invalid, skipped_cells, table_checked);
      if (max_clocks_per_100_cells != 0) begin
        longint span;
        span = last_out_cycle - first_out_cycle + 1;
        $display("%s: %0d clocks for %0d output cells", NAME, span, checked_cells);
        if (span * 100 > longint'(max_clocks_per_100_cells) * longint'(checked_cells))
          $fatal(
              1, "%s: output slower than %0d clocks per 100 cells", NAME, max_clocks_per_100_cells
          );
      end
      $display("TEST PASSED");
      $finish;
    end
  end

  // watchdog
  initial begin
    if (!$value$plusargs("cycles=%d", watchdog_cycles)) watchdog_cycles = 1000000;
    repeat (watchdog_cycles) @(posedge i_clk);
    if (i_selected) $fatal(1, "%s: watchdog after %0d cycles", NAME, watchdog_cycles);
  end

  // cover points
  zk_reset_cover u_reset_cover (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n),
      .i_dp_rst_n(dp_rst_n),
      .i_traffic (in_valid || tbus_req.valid)
  );

endmodule
