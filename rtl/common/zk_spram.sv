module zk_spram #(
    parameter  int DEPTH  = 1024,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_test_mode,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_sleep
);

  localparam int BITS = DEPTH * WIDTH;

  logic access;
  assign access = i_ce && !i_sleep;

  // simulation keeps a plain array unless the macro tiling is under test
`ifdef SYNTHESIS
  localparam bit TILING = 1'b1;
`elsif ZK_SPRAM_TILED
  localparam bit TILING = 1'b1;
`else
  localparam bit TILING = 1'b0;
`endif
  localparam bit TILED = TILING && (BITS > 4096);

  if (!TILED) begin : g_array
    logic [WIDTH-1:0] mem_r     [DEPTH];
    logic [WIDTH-1:0] rdata_r;
    logic             write_clk;
    logic             read_clk;

    // an array this small is flops, clocked only when written or read
    zk_cg u_write_cg (
        .i_clk        (i_clk),
        .i_enable     (access && i_we),
        .i_test_enable(i_test_mode),
        .o_clk        (write_clk)
    );

    zk_cg u_read_cg (
        .i_clk        (i_clk),
        .i_enable     (access && !i_we),
        .i_test_enable(i_test_mode),
        .o_clk        (read_clk)
    );

    always_ff @(posedge write_clk) begin
      if (access && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
    end

`ifndef SYNTHESIS
    // contents are lost in sleep, so a woken word reads as noise until written
    logic             sleep_r;
    logic             read_r;
    logic             lost_r    [DEPTH];
    logic [WIDTH-1:0] noise_r;
    logic [WIDTH-1:0] read_word;

    always_ff @(posedge i_clk) begin
      sleep_r <= i_sleep;
      read_r <= access && !i_we;
      noise_r <= WIDTH'({
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      });
      if (sleep_r && !i_sleep) begin
        for (int word = 0; word < DEPTH; word++) begin
          lost_r[word] <= 1'b1;
        end
      end else if (access && i_we) begin
        lost_r[i_addr] <= 1'b0;
      end
    end

    assign read_word = lost_r[i_addr] ? noise_r : mem_r[i_addr];

    always_ff @(posedge read_clk) begin
      if (access && !i_we) begin
        rdata_r <= read_word;
      end
    end

    // data out is defined only after a read
    assign o_rdata = read_r ? rdata_r : noise_r;
`else
    always_ff @(posedge read_clk) begin
      if (access && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;
`endif
  end else begin : g_macros
    // macro shape by depth
    localparam int MACRO_DEPTH = (DEPTH > 256) ? 2048 : (DEPTH > 64) ? 256 : 64;
    localparam int MACRO_WIDTH = (DEPTH > 256) ? 39 : (DEPTH > 64) ? 32 : 256;
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_W = COLS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row_sel;
    logic [ROW_W-1:0] row_sel_r;
    logic [PAD_W-1:0] wdata_pad;
    logic [PAD_W-1:0] row_rdata[ROWS];

    if (ROWS > 1) begin : g_row_addr
      assign row_sel = ROW_W'(i_addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign row_sel = '0;
    end
    assign macro_addr = MACRO_ADDR_W'(i_addr);
    assign wdata_pad  = PAD_W'(i_wdata);

    always_ff @(posedge i_clk) begin
      if (access && !i_we) begin
        row_sel_r <= row_sel;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_ce;
      assign row_ce = access && (row_sel == ROW_W'(row));
      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MACRO_WIDTH-1:0] tile_rdata;
        if (MACRO_DEPTH == 2048) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (row_ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (MACRO_DEPTH == 256) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (row_ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata)
          );
        end
        assign row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;
      end
    end

    assign o_rdata = WIDTH'(row_rdata[row_sel_r]);
  end

`ifndef SYNTHESIS
  // no access while asleep
  a_no_access_asleep :
  assert property (@(posedge i_clk) !(i_sleep && i_ce));
  a_addr_in_range :
  assert property (@(posedge i_clk) i_ce |-> (int'(i_addr) < DEPTH));
`endif

endmodule
