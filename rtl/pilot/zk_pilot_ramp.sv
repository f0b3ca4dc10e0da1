module zk_pilot_ramp
  import zk_build_pkg::*;
  import zk_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_start,
    input  logic               i_seek,
    input  logic               i_valid,
    input  logic signed [12:0] i_move,
    input  zk_mode_e           i_mode,
    input  zk_carrier_t        i_carrier,
    input  logic        [ 3:0] i_fft_bits,
    input  logic        [12:0] i_fft_mask,
    output logic               o_ready,
    output logic        [12:0] o_angle,
    output logic               o_sp_slot,
    output logic        [ 1:0] o_sp_index
);

  localparam int MOVE_W = 13;
  localparam logic [3:0] LOG2_MIN = 4'(unsigned'(FFT_LOG2_MIN));

  // window offset and ramp phase
  logic [MOVE_W-1:0] offset_acc_r;
  logic [MOVE_W-1:0] ramp_r;
  logic [MOVE_W-1:0] angle_r;
  logic signed [CARRIER_W:0] f0_r;
  logic ramp_init_r;

  // carrier position in 12 for the SP candidates
  logic [CARRIER_W-1:0] mod12_r;
  logic [3:0] mod12_step_r;
  logic [3:0] cm12_r;

  // window offset, once per symbol
  logic [MOVE_W-1:0] offset_next;
  assign offset_next = (offset_acc_r + unsigned'(i_move)) & MOVE_W'(
      (14'd1 << (LOG2_MIN + 4'(i_mode))) - 14'd1);

  logic [MOVE_W-1:0] ramp_product;
  assign ramp_product = unsigned'(MOVE_W'(f0_r * $signed({1'b0, offset_acc_r})));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offset_acc_r <= '0;
      ramp_init_r  <= 1'b0;
    end else begin
      if (i_start) begin
        offset_acc_r <= offset_next;
        ramp_init_r  <= 1'b0;
      end else if (i_seek) begin
        ramp_init_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      f0_r <= $signed({1'b0, i_carrier}) -
          $signed({1'b0, 13'd13 * CARRIER_W'(seg_carriers(i_mode)) >> 1});
    end
    if (i_seek && !ramp_init_r) begin
      ramp_r <= ramp_product & i_fft_mask;
    end else if (i_valid) begin
      ramp_r <= (ramp_r + offset_acc_r) & i_fft_mask;
    end
    if (i_valid) begin
      angle_r <= ramp_r << (4'd13 - i_fft_bits);
    end
  end

  // c0 mod 12 by long division
  logic [CARRIER_W-1:0] mod12_div;
  assign mod12_div = 13'd12 << (4'd8 - mod12_step_r);
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mod12_step_r <= '0;
    end else if (i_start) begin
      mod12_step_r <= '0;
    end else if (i_seek && mod12_step_r != 4'd9) begin
      mod12_step_r <= mod12_step_r + 4'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      mod12_r <= i_carrier;
    end else if (i_seek && mod12_step_r != 4'd9) begin
      if (mod12_r >= mod12_div) begin
        mod12_r <= mod12_r - mod12_div;
      end
    end
    if (i_seek) begin
      cm12_r <= 4'(mod12_r);
    end else if (i_valid) begin
      cm12_r <= (cm12_r == 4'd11) ? 4'd0 : cm12_r + 4'd1;
    end
  end

  always_comb begin
    o_sp_slot  = 1'b1;
    o_sp_index = 2'd0;
    case (cm12_r)
      4'd0: o_sp_index = 2'd0;
      4'd3: o_sp_index = 2'd1;
      4'd6: o_sp_index = 2'd2;
      4'd9: o_sp_index = 2'd3;
      default: o_sp_slot = 1'b0;
    endcase
  end

  assign o_ready = ramp_init_r && (mod12_step_r == 4'd9);
  assign o_angle = angle_r;

endmodule
