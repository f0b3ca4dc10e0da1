module zk_pilot_tables
  import zk_pkg::*;
  import zk_pilot_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_dp_rst_n,
    input  logic                          i_test_mode,
    input  logic                          i_pos_rd,
    input  logic         [POS_ADDR_W-1:0] i_pos_addr,
    input  logic                          i_ref_rd,
    input  logic         [REF_ADDR_W-1:0] i_ref_addr,
    output logic         [          31:0] o_pos_coh,
    output logic         [          31:0] o_pos_dif,
    output logic         [          31:0] o_ref,
    input  zk_tbus_req_t                  i_tbus_req,
    output zk_tbus_rsp_t                  o_tbus_rsp
);

  typedef enum logic [2:0] {
    T_IDLE,
    T_ACCESS,
    T_CAPTURE,
    T_MERGE,
    T_WRITE_BACK,
    T_ANSWER
  } table_state_e;

  table_state_e state_r;
  logic is_pos_r;
  logic is_dif_r;
  logic write_r;
  logic [POS_ADDR_W-1:0] pos_addr_r;
  logic [REF_ADDR_W-1:0] ref_addr_r;
  logic [4:0] ref_bit_r;
  logic [31:0] wdata_r;
  logic [31:0] word_r;

  // request decode
  logic own;
  logic [1:0] req_mode;
  logic req_dif;
  zk_segment_t req_seg;
  logic [6:0] req_entry;
  logic pos_ok;
  logic ref_ok;
  logic req_err;
  assign own = i_tbus_req.valid &&
      ((i_tbus_req.table_id == TABLE_PILOT_POS) || (i_tbus_req.table_id == TABLE_PILOT_REF));
  assign req_mode = (i_tbus_req.table_id == TABLE_PILOT_POS) ? i_tbus_req.index[13:12] :
      i_tbus_req.index[14:13];
  assign req_dif = i_tbus_req.index[11];
  assign req_seg = i_tbus_req.index[10:7];
  assign req_entry = i_tbus_req.index[6:0];
  assign pos_ok = (i_tbus_req.index[15:14] == 2'b00) && (req_mode != 2'd3) && (req_seg < 4'd13) &&
      ({2'b00, req_entry} < {4'b0000, pos_entries(
      zk_mode_e'(req_mode)
  )});
  assign ref_ok = !i_tbus_req.index[15] && (req_mode != 2'd3);
  always_comb begin
    if (i_tbus_req.table_id == TABLE_PILOT_POS) begin
      req_err = !pos_ok;
    end else begin
      req_err = !ref_ok;
    end
    // tables are in use whenever the datapath runs
    if (i_tbus_req.write && i_dp_rst_n) begin
      req_err = 1'b1;
    end
  end

  // RAM ports, datapath first
  logic bus_pos;
  logic bus_ref;
  logic bus_write;
  logic pos_ce;
  logic pos_coh_we;
  logic pos_dif_we;
  logic ref_ce;
  logic ref_we;
  logic [POS_ADDR_W-1:0] ram_pos_addr;
  logic [REF_ADDR_W-1:0] ref_addr;
  logic [31:0] ref_wdata;

  // a write must not land once the datapath has left reset
  logic write_blocked;
  assign write_blocked = write_r && i_dp_rst_n;

  always_comb begin
    bus_pos   = 1'b0;
    bus_ref   = 1'b0;
    bus_write = 1'b0;
    case (state_r)
      T_ACCESS: begin
        bus_pos   = is_pos_r && !i_pos_rd && !write_blocked;
        bus_ref   = !is_pos_r && !i_ref_rd && !write_blocked;
        bus_write = is_pos_r && write_r;
      end
      T_WRITE_BACK: begin
        bus_ref   = !i_ref_rd && !write_blocked;
        bus_write = 1'b1;
      end
      T_IDLE, T_CAPTURE, T_MERGE, T_ANSWER: ;
      default: ;
    endcase
  end

  assign pos_ce = i_pos_rd || (bus_pos && i_rst_n);
  assign ram_pos_addr = i_pos_rd ? i_pos_addr : pos_addr_r;
  assign pos_coh_we = bus_pos && i_rst_n && bus_write && !is_dif_r;
  assign pos_dif_we = bus_pos && i_rst_n && bus_write && is_dif_r;
  assign ref_ce = i_ref_rd || (bus_ref && i_rst_n);
  assign ref_addr = i_ref_rd ? i_ref_addr : ref_addr_r;
  assign ref_we = bus_ref && i_rst_n && bus_write;
  assign ref_wdata = word_r;

  zk_spram #(
      .DEPTH(POS_DEPTH),
      .WIDTH(32)
  ) u_pos_coh (
      .i_clk  (i_clk),
      .i_test_mode(i_test_mode),
      .i_ce   (pos_ce && !pos_dif_we),
      .i_we   (pos_coh_we),
      .i_addr (ram_pos_addr),
      .i_wdata(wdata_r),
      .o_rdata(o_pos_coh),
      .i_sleep(1'b0)
  );

  zk_spram #(
      .DEPTH(POS_DEPTH),
      .WIDTH(32)
  ) u_pos_dif (
      .i_clk  (i_clk),
      .i_test_mode(i_test_mode),
      .i_ce   (pos_ce && !pos_coh_we),
      .i_we   (pos_dif_we),
      .i_addr (ram_pos_addr),
      .i_wdata(wdata_r),
      .o_rdata(o_pos_dif),
      .i_sleep(1'b0)
  );

  zk_spram #(
      .DEPTH(REF_DEPTH),
      .WIDTH(32)
  ) u_ref (
      .i_clk  (i_clk),
      .i_test_mode(i_test_mode),
      .i_ce   (ref_ce),
      .i_we   (ref_we),
      .i_addr (ref_addr),
      .i_wdata(ref_wdata),
      .o_rdata(o_ref),
      .i_sleep(1'b0)
  );

  // request sequence
  logic granted;
  assign granted = bus_pos || bus_ref;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= T_IDLE;
      o_tbus_rsp <= TBUS_RSP_IDLE;
    end else begin
      o_tbus_rsp <= TBUS_RSP_IDLE;
      case (state_r)
        T_IDLE: begin
          if (own) begin
            if (req_err) begin
              o_tbus_rsp.ack <= 1'b1;
              o_tbus_rsp.err <= 1'b1;
              state_r <= T_ANSWER;
            end else begin
              state_r <= T_ACCESS;
            end
          end
        end
        T_ACCESS, T_CAPTURE, T_MERGE, T_WRITE_BACK: begin
          if (write_blocked) begin
            o_tbus_rsp.ack <= 1'b1;
            o_tbus_rsp.err <= 1'b1;
            state_r <= T_ANSWER;
          end else if (state_r == T_ACCESS) begin
            if (granted) begin
              if (bus_write) begin
                o_tbus_rsp.ack <= 1'b1;
                state_r <= T_ANSWER;
              end else begin
                state_r <= T_CAPTURE;
              end
            end
          end else if (state_r == T_CAPTURE) begin
            if (write_r) begin
              state_r <= T_MERGE;
            end else begin
              o_tbus_rsp.ack <= 1'b1;
              o_tbus_rsp.rdata <= is_pos_r ? (is_dif_r ? o_pos_dif : o_pos_coh) :
                  {31'd0, o_ref[ref_bit_r]};
              state_r <= T_ANSWER;
            end
          end else if (state_r == T_MERGE) begin
            state_r <= T_WRITE_BACK;
          end else if (granted) begin
            o_tbus_rsp.ack <= 1'b1;
            state_r <= T_ANSWER;
          end
        end
        T_ANSWER: state_r <= T_IDLE;
        default:  state_r <= T_IDLE;
      endcase
    end
  end

  // request fields
  always_ff @(posedge i_clk) begin
    if (state_r == T_IDLE && own) begin
      is_pos_r   <= (i_tbus_req.table_id == TABLE_PILOT_POS);
      is_dif_r   <= req_dif;
      write_r    <= i_tbus_req.write;
      pos_addr_r <= pos_addr(zk_mode_e'(req_mode), req_seg, req_entry[4:0]);
      ref_addr_r <= {req_mode, i_tbus_req.index[12:5]};
      ref_bit_r  <= i_tbus_req.index[4:0];
      wdata_r    <= i_tbus_req.wdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == T_CAPTURE) begin
      word_r <= o_ref;
    end else if (state_r == T_MERGE) begin
      word_r[ref_bit_r] <= wdata_r[0];
    end
  end

`ifndef SYNTHESIS
  a_ack_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tbus_rsp.ack |=> !o_tbus_rsp.ack);
  a_no_write_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pos_coh_we || pos_dif_we || ref_we) |-> !i_dp_rst_n);
`endif

endmodule
