module zk_regs_counters #(
    parameter int COUNTERS = 12,
    parameter int WIDTH    = 32
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic [COUNTERS-1:0]            i_increment,
    input  logic [COUNTERS-1:0]            i_clear,
    output logic [COUNTERS-1:0][WIDTH-1:0] o_count
);

  logic [COUNTERS-1:0][WIDTH-1:0] count_r;

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    logic [WIDTH-1:0] count_nxt;
    logic             count_en;

    // an event in the clearing cycle is the first count after the clear
    always_comb begin
      if (i_clear[counter]) begin
        count_nxt = WIDTH'(i_increment[counter]);
      end else if (&count_r[counter]) begin
        count_nxt = count_r[counter];
      end else begin
        count_nxt = count_r[counter] + 1'b1;
      end
    end

    assign count_en = i_clear[counter] || i_increment[counter];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r[counter] <= '0;
      end else if (count_en) begin
        count_r[counter] <= count_nxt;
      end
    end
  end

  assign o_count = count_r;

`ifndef SYNTHESIS
  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_check
    a_saturate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      &count_r[counter] && !i_clear[counter] |=> &count_r[counter]);
    a_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear[counter] |=> count_r[counter] == WIDTH'($past(
        i_increment[counter]
    )));
  end
`endif

endmodule
