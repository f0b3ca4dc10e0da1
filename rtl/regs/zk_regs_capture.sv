module zk_regs_capture #(
    parameter int WIDTH = 204
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_release,
    input  logic             i_clear_missed,
    output logic             o_captured,
    output logic             o_valid,
    output logic             o_missed,
    output logic [WIDTH-1:0] o_data
);

  logic             valid_r;
  logic             missed_r;
  logic             captured_r;
  logic [WIDTH-1:0] data_r;
  logic             capture;

  // the buffer is loaded only while firmware is not reading it, so words never tear
  assign capture = i_valid && (!valid_r || i_release);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r    <= 1'b0;
      missed_r   <= 1'b0;
      captured_r <= 1'b0;
    end else begin
      valid_r    <= capture || (valid_r && !i_release);
      missed_r   <= (i_valid && !capture) || (missed_r && !i_clear_missed);
      captured_r <= capture;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_r <= '0;
    end else if (capture) begin
      data_r <= i_data;
    end
  end

  assign o_captured = captured_r;
  assign o_valid = valid_r;
  assign o_missed = missed_r;
  assign o_data = data_r;

`ifndef SYNTHESIS
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r && !i_release |=> $stable(
      data_r
  ));
  a_valid_after_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture |=> valid_r && captured_r);
`endif

endmodule
