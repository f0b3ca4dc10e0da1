module zk_pilot_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 16,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  logic [WIDTH-1:0] entry_r[DEPTH];
  logic [COUNT_W-1:0] count_r;
  logic pop;
  logic [COUNT_W-1:0] write_at;

  assign pop = o_valid && i_ready;
  assign write_at = pop ? count_r - COUNT_W'(1'b1) : count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      o_valid <= 1'b0;
    end else if (i_push || pop) begin
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(pop);
      o_valid <= (count_r + COUNT_W'(i_push) - COUNT_W'(pop)) != '0;
    end
  end

  // entry 0 is the head, so the output comes straight from a flop
  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
    logic load;
    assign load = (i_push && (write_at == COUNT_W'(unsigned'(slot)))) || (pop && (COUNT_W'(unsigned'(slot)) < count_r));
    always_ff @(posedge i_clk) begin
      if (load) begin
        if (i_push && (write_at == COUNT_W'(unsigned'(slot)))) begin
          entry_r[slot] <= i_data;
        end else if (slot < DEPTH - 1) begin
          entry_r[slot] <= entry_r[(slot+1)%DEPTH];
        end
      end
    end
  end

  assign o_data  = entry_r[0];
  assign o_count = count_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (count_r < COUNT_W'(unsigned'(DEPTH))) || pop);
  a_hold_until_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_ready) |=> (o_valid && $stable(
      o_data
  )));
`endif

endmodule
