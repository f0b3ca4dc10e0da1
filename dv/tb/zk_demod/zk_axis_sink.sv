module zk_axis_sink (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_tvalid,
    output logic       o_tready,
    input  logic [7:0] i_tdata,
    input  logic       i_tlast,
    input  logic [2:0] i_tuser
);

  import zk_demod_tb_pkg::*;

  // controls
  int            ready_percent = 100;
  bit            stall = 1'b0;
  // set while the datapath is held in reset: no packet may start
  bit            idle_required = 1'b0;
  longint        idle_from = 0;

  // state seen by the tests
  longint        cycle = 0;
  int            byte_index = 0;
  int            packets = 0;
  int            packets_started = 0;
  longint        bytes = 0;
  packet_t       done                 [$];
  packet_t       current;

  logic          valid_q = 1'b0;
  logic          ready_q = 1'b0;
  logic          rst_q = 1'b0;
  logic    [7:0] data_q;
  logic          last_q;
  logic    [2:0] user_q;
  bit            handshake_q = 1'b0;
  bit            start_counted = 1'b0;
  longint        start_cycle = 0;

  initial o_tready = 1'b0;

  // the sink is reset with the block and never ready in reset
  always @(negedge i_clk) begin
    if (!i_rst_n || stall) o_tready <= 1'b0;
    else o_tready <= ($urandom_range(99) < ready_percent);
  end

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      if (!rst_q && i_tvalid === 1'b1 && cycle > 2)
        $fatal(1, "sink: o_ts_tvalid high in the second cycle of i_rst_n");
      byte_index = 0;
      start_counted = 1'b0;
      handshake_q <= 1'b0;
    end else begin
      if ($isunknown(i_tvalid)) $fatal(1, "sink: o_ts_tvalid unknown at cycle %0d", cycle);

      // a stalled transfer holds
      if (rst_q && valid_q && !ready_q) begin
        if (!i_tvalid)
          $fatal(1, "sink: o_ts_tvalid dropped without a handshake at cycle %0d", cycle);
        if (i_tdata != data_q || i_tlast != last_q || i_tuser != user_q)
          $fatal(1, "sink: data, last or user changed while stalled at cycle %0d", cycle);
      end

      // the packet in flight goes on byte after byte
      if (rst_q && handshake_q && byte_index != 0 && !i_tvalid)
        $fatal(
            1, "sink: o_ts_tvalid fell inside a packet at byte %0d, cycle %0d", byte_index, cycle
        );

      if (i_tvalid && byte_index == 0 && !start_counted) begin
        packets_started++;
        start_counted = 1'b1;
        start_cycle   = cycle;
        if (idle_required && cycle > idle_from + 1)
          $fatal(
              1, "sink: a packet started at cycle %0d while the datapath is held in reset", cycle
          );
      end

      if (i_tvalid && o_tready) begin
        if ($isunknown({i_tdata, i_tlast, i_tuser}))
          $fatal(1, "sink: unknown data, last or user at cycle %0d", cycle);
        if (byte_index == 0) begin
          if (i_tdata != 8'h47)
            $fatal(1, "sink: packet %0d starts with 0x%02h, not the sync byte", packets, i_tdata);
          current.user = i_tuser;
          current.first_cycle = start_cycle;
        end else if (i_tuser != current.user) begin
          $fatal(1, "sink: tuser changed from %0d to %0d at byte %0d of packet %0d", current.user,
                 i_tuser, byte_index, packets);
        end
        if (i_tlast != (byte_index == PACKET_BYTES - 1))
          $fatal(1, "sink: tlast %0d at byte %0d of packet %0d", i_tlast, byte_index, packets);
        current.data[byte_index] = i_tdata;
        bytes++;
        if (byte_index == PACKET_BYTES - 1) begin
          current.last_cycle = cycle;
          done.push_back(current);
          packets++;
          byte_index = 0;
          start_counted = 1'b0;
        end else begin
          byte_index++;
        end
      end
      handshake_q <= i_tvalid && o_tready;
    end
    rst_q   <= i_rst_n;
    valid_q <= i_tvalid;
    ready_q <= o_tready;
    data_q  <= i_tdata;
    last_q  <= i_tlast;
    user_q  <= i_tuser;
  end

  // the same rules as properties
  a_hold_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid && !o_tready |=> i_tvalid);

  a_hold_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid && !o_tready |=> $stable(
      i_tdata
  ) && $stable(
      i_tlast
  ) && $stable(
      i_tuser
  ));

  a_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n && $past(!i_rst_n) |-> !i_tvalid);

endmodule
