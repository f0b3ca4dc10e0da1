module zk_fft_twiddle
  import zk_fft_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_en,
    input  logic        [ FFT_CIRCLE_W-1:0] i_angle,
    output logic signed [FFT_TWIDDLE_W-1:0] o_re,
    output logic signed [FFT_TWIDDLE_W-1:0] o_im
);

  localparam int OCTANT_W = 3;
  localparam int INDEX_W = 11;
  localparam logic [INDEX_W-1:0] QUARTER_PI = INDEX_W'(1024);

  logic [OCTANT_W-1:0] octant;
  logic [INDEX_W-1:0] index_nxt;
  logic [INDEX_W-1:0] index_r;
  logic [OCTANT_W-1:0] octant_r;
  logic [OCTANT_W-1:0] octant_rr;
  logic [14:0] table_cos;
  logic [14:0] table_sin;
  logic signed [FFT_TWIDDLE_W-1:0] c_value;
  logic signed [FFT_TWIDDLE_W-1:0] s_value;
  logic signed [FFT_TWIDDLE_W-1:0] cos_nxt;
  logic signed [FFT_TWIDDLE_W-1:0] sin_nxt;
  logic signed [FFT_TWIDDLE_W-1:0] re_r;
  logic signed [FFT_TWIDDLE_W-1:0] im_r;

  // octant fold
  assign octant = i_angle[FFT_CIRCLE_W-1-:OCTANT_W];
  always_comb begin
    if (octant[0]) begin
      index_nxt = QUARTER_PI - {1'b0, i_angle[9:0]};
    end else begin
      index_nxt = {1'b0, i_angle[9:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      index_r   <= index_nxt;
      octant_r  <= octant;
      octant_rr <= octant_r;
    end
  end

  zk_fft_twiddle_rom u_rom (
      .i_clk  (i_clk),
      .i_en   (i_en),
      .i_index(index_r),
      .o_cos  (table_cos),
      .o_sin  (table_sin)
  );

  // unfold by octant
  assign c_value = $signed({1'b0, table_cos});
  assign s_value = $signed({1'b0, table_sin});
  always_comb begin
    case (octant_rr)
      3'd0: begin
        cos_nxt = c_value;
        sin_nxt = s_value;
      end
      3'd1: begin
        cos_nxt = s_value;
        sin_nxt = c_value;
      end
      3'd2: begin
        cos_nxt = -s_value;
        sin_nxt = c_value;
      end
      3'd3: begin
        cos_nxt = -c_value;
        sin_nxt = s_value;
      end
      3'd4: begin
        cos_nxt = -c_value;
        sin_nxt = -s_value;
      end
      3'd5: begin
        cos_nxt = -s_value;
        sin_nxt = -c_value;
      end
      3'd6: begin
        cos_nxt = s_value;
        sin_nxt = -c_value;
      end
      default: begin
        cos_nxt = c_value;
        sin_nxt = -s_value;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      re_r <= cos_nxt;
      im_r <= -sin_nxt;
    end
  end

  assign o_re = re_r;
  assign o_im = im_r;

endmodule
