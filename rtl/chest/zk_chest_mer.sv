module zk_chest_mer
  import zk_pkg::*;
  import zk_chest_pkg::*;
  import zk_chest_rom_pkg::*;
#(
    parameter int LAYERS = zk_build_pkg::LAYERS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                        i_valid,
    input logic signed [CELL_IQ_W-1:0] i_cell_i,
    input logic signed [CELL_IQ_W-1:0] i_cell_q,
    input zk_mod_e                     i_modulation,
    input logic        [          1:0] i_layer,

    output logic [15:0] o_mer[LAYERS_MAX],
    output logic        o_busy
);

  localparam int ERR_W = 15;
  localparam int ACC_W = ERR_W + MER_CELLS_LOG2;
  localparam int COUNT_W = MER_CELLS_LOG2;

  // distance to the nearest grid point on one axis
  function automatic logic signed [8:0] axis_error(input logic signed [CELL_IQ_W-1:0] value,
                                                   input zk_mod_e modulation);
    logic signed [8:0] level;
    logic signed [8:0] wide;
    wide = 9'(value);
    case (modulation)
      MOD_64QAM: begin
        level = ((wide >>> 5) <<< 1) + 9'sd1;
        if (level > 9'sd7) level = 9'sd7;
        if (level < -9'sd7) level = -9'sd7;
        return wide - (level <<< 4);
      end
      MOD_16QAM: begin
        level = ((wide >>> 6) <<< 1) + 9'sd1;
        if (level > 9'sd3) level = 9'sd3;
        if (level < -9'sd3) level = -9'sd3;
        return wide - (level <<< 5);
      end
      MOD_DQPSK, MOD_QPSK, MOD_NONE: begin
        level = wide[8] ? -9'sd1 : 9'sd1;
        return wide - (level <<< 5);
      end
      default: begin
        level = wide[8] ? -9'sd1 : 9'sd1;
        return wide - (level <<< 5);
      end
    endcase
  endfunction

  // errors and squares
  logic err_valid_r;
  logic signed [8:0] err_i_r;
  logic signed [8:0] err_q_r;
  logic [1:0] err_layer_r;
  zk_mod_e err_mod_r;
  logic square_valid_r;
  logic [13:0] square_i_r;
  logic [13:0] square_q_r;
  logic [1:0] square_layer_r;
  zk_mod_e square_mod_r;
  logic sq_valid_r;
  logic [ERR_W-1:0] sq_r;
  logic [1:0] sq_layer_r;
  zk_mod_e sq_mod_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      square_valid_r <= 1'b0;
      sq_valid_r <= 1'b0;
    end else begin
      err_valid_r <= i_valid;
      square_valid_r <= err_valid_r;
      sq_valid_r <= square_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      err_i_r <= axis_error(i_cell_i, i_modulation);
      err_q_r <= axis_error(i_cell_q, i_modulation);
      err_layer_r <= i_layer;
      err_mod_r <= i_modulation;
    end
    if (err_valid_r) begin
      square_i_r <= 14'(unsigned'(18'(err_i_r * err_i_r)));
      square_q_r <= 14'(unsigned'(18'(err_q_r * err_q_r)));
      square_layer_r <= err_layer_r;
      square_mod_r <= err_mod_r;
    end
    if (square_valid_r) begin
      sq_r <= ERR_W'(square_i_r) + ERR_W'(square_q_r);
      sq_layer_r <= square_layer_r;
      sq_mod_r <= square_mod_r;
    end
  end

  // accumulation per layer
  logic [ACC_W-1:0] acc_r[LAYERS_MAX];
  logic [COUNT_W-1:0] count_r[LAYERS_MAX];
  logic done_valid_r;
  logic [ACC_W-1:0] done_sum_r;
  logic [1:0] done_layer_r;
  zk_mod_e done_mod_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int layer = 0; layer < LAYERS_MAX; layer++) begin
        acc_r[layer]   <= '0;
        count_r[layer] <= '0;
      end
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= 1'b0;
      if (sq_valid_r && int'(sq_layer_r) < LAYERS) begin
        if (count_r[sq_layer_r] == '1) begin
          acc_r[sq_layer_r] <= '0;
          done_valid_r <= 1'b1;
        end else begin
          acc_r[sq_layer_r] <= acc_r[sq_layer_r] + ACC_W'(sq_r);
        end
        count_r[sq_layer_r] <= count_r[sq_layer_r] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (sq_valid_r && int'(sq_layer_r) < LAYERS && count_r[sq_layer_r] == '1) begin
      done_sum_r   <= acc_r[sq_layer_r] + ACC_W'(sq_r);
      done_layer_r <= sq_layer_r;
      done_mod_r   <= sq_mod_r;
    end
  end

  // log2 of the error sum, then the dB value in four stages
  logic log_valid_r;
  logic [LZ_W-1:0] log_n_r;
  logic log_zero_r;
  logic [ACC_W-1:0] log_sum_r;
  logic [1:0] log_layer_r;
  zk_mod_e log_mod_r;
  logic mant_valid_r;
  logic [LZ_W-1:0] mant_n_r;
  logic [5:0] mant_r;
  logic mant_zero_r;
  logic [1:0] mant_layer_r;
  zk_mod_e mant_mod_r;
  logic lg_valid_r;
  logic [13:0] lg_r;
  logic lg_zero_r;
  logic [1:0] lg_layer_r;
  zk_mod_e lg_mod_r;
  logic diff_valid_r;
  logic signed [14:0] diff_r;
  logic diff_zero_r;
  logic [1:0] diff_layer_r;
  logic db_valid_r;
  logic signed [24:0] db_r;
  logic db_zero_r;
  logic [1:0] db_layer_r;

  // only the six bits below the leading one are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ACC_W-1:0] log_normalized;
  /* verilator lint_on UNUSEDSIGNAL */
  assign log_normalized = log_sum_r << (5'(unsigned'(ACC_W - 1)) - log_n_r);

  logic [12:0] mer_c;
  always_comb begin
    case (lg_mod_r)
      MOD_16QAM: mer_c = MER_C_16QAM;
      MOD_64QAM: mer_c = MER_C_64QAM;
      MOD_DQPSK, MOD_QPSK, MOD_NONE: mer_c = MER_C_QPSK;
      default: mer_c = MER_C_QPSK;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_valid_r  <= 1'b0;
      mant_valid_r <= 1'b0;
      lg_valid_r   <= 1'b0;
      diff_valid_r <= 1'b0;
      db_valid_r   <= 1'b0;
    end else begin
      log_valid_r  <= done_valid_r;
      mant_valid_r <= log_valid_r;
      lg_valid_r   <= mant_valid_r;
      diff_valid_r <= lg_valid_r;
      db_valid_r   <= diff_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_valid_r) begin
      log_n_r <= msb_index(32'(done_sum_r));
      log_zero_r <= (done_sum_r == '0);
      log_sum_r <= done_sum_r;
      log_layer_r <= done_layer_r;
      log_mod_r <= done_mod_r;
    end
    if (log_valid_r) begin
      mant_n_r <= log_n_r;
      mant_r <= log_normalized[ACC_W-2-:6];
      mant_zero_r <= log_zero_r;
      mant_layer_r <= log_layer_r;
      mant_mod_r <= log_mod_r;
    end
    if (mant_valid_r) begin
      lg_r <= 14'({mant_n_r, 8'd0}) + 14'(LOG_MANTISSA[mant_r]);
      lg_zero_r <= mant_zero_r;
      lg_layer_r <= mant_layer_r;
      lg_mod_r <= mant_mod_r;
    end
    if (lg_valid_r) begin
      diff_r <= $signed({2'b0, mer_c}) - $signed({1'b0, lg_r});
      diff_zero_r <= lg_zero_r;
      diff_layer_r <= lg_layer_r;
    end
    if (diff_valid_r) begin
      db_r <= 25'(diff_r) * 25'($signed({1'b0, MER_DB_PER_LOG2}));
      db_zero_r <= diff_zero_r;
      db_layer_r <= diff_layer_r;
    end
  end

  // register per layer
  logic [15:0] mer_r[LAYERS_MAX];
  logic signed [24:0] db_rounded;
  assign db_rounded = (db_r + 25'sd128) >>> 8;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int layer = 0; layer < LAYERS_MAX; layer++) mer_r[layer] <= '0;
    end else if (db_valid_r) begin
      if (db_zero_r) mer_r[db_layer_r] <= 16'hFFFF;
      else if (db_rounded < 0) mer_r[db_layer_r] <= '0;
      else if (db_rounded > 25'sd65535) mer_r[db_layer_r] <= 16'hFFFF;
      else mer_r[db_layer_r] <= 16'(unsigned'(db_rounded));
    end
  end

  assign o_mer = mer_r;

  assign o_busy = err_valid_r || square_valid_r || sq_valid_r || done_valid_r || log_valid_r
      || mant_valid_r || lg_valid_r || diff_valid_r || db_valid_r;

`ifndef SYNTHESIS
  a_layer_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> int'(i_layer) < LAYERS);
`endif

endmodule
