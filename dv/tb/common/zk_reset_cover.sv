module zk_reset_cover #(
    parameter int RECENT = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,
    input logic i_traffic
);

  logic rst_n_r = 1'b1;
  logic dp_rst_n_r = 1'b1;
  int quiet_r = RECENT;
  logic rst_alone_r = 1'b0;
  logic dp_rst_alone_r = 1'b0;

  // a reset counts when it began within RECENT cycles of traffic; a DP reset
  // counts only while i_rst_n stays released, because i_rst_n resets the
  // datapath too
  always_ff @(posedge i_clk) begin
    rst_n_r    <= i_rst_n;
    dp_rst_n_r <= i_dp_rst_n;
    quiet_r    <= i_traffic ? 0 : (quiet_r < RECENT ? quiet_r + 1 : RECENT);
    if (rst_n_r && !i_rst_n) rst_alone_r <= quiet_r < RECENT;
    if (dp_rst_n_r && !i_dp_rst_n) dp_rst_alone_r <= quiet_r < RECENT && i_rst_n;
    else if (!i_rst_n) dp_rst_alone_r <= 1'b0;
  end

  c_rst_mid_traffic_access :
  cover property (@(posedge i_clk) !rst_n_r && i_rst_n && rst_alone_r && i_traffic);
  c_dp_rst_mid_traffic_access :
  cover property (@(posedge i_clk) i_rst_n && !dp_rst_n_r && i_dp_rst_n && dp_rst_alone_r && i_traffic);

endmodule
