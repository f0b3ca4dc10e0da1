module zk_rs_forney
  import zk_rs_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_load,
    input  locator_t   i_lambda,
    input  evaluator_t i_omega,
    // one packet byte issued, from byte 1 on
    input  logic       i_step,
    // error value for the byte issued three cycles earlier
    output gf_t        o_error
);

  localparam int FIRST_BYTE = 1;
  localparam int X_FIRST = RS_SHORTENED + 1 + FIRST_BYTE;
  // the reformulated algorithm leaves omega scaled, so the value is x^16 omega(x) / (x lambda'(x))
  localparam int OMEGA_SHIFT = RS_PARITY;

  locator_t lambda_terms_r;
  evaluator_t omega_terms_r;

  gf_t locator_sum;
  gf_t odd_sum;
  gf_t omega_sum;

  logic stage1_valid_r;
  logic stage1_root_r;
  gf_t stage1_odd_r;
  gf_t stage1_omega_r;

  logic stage2_valid_r;
  logic stage2_root_r;
  gf_t stage2_inverse_r;
  gf_t stage2_omega_r;

  gf_t error_r;

  // terms at byte k hold lambda_j x^j and omega_i x^(i+16) with x = alpha^(k+52)
  always_ff @(posedge i_clk) begin
    // reset for the same reason as the berlekamp-massey cells
    if (!i_rst_n) begin
      lambda_terms_r <= '0;
      omega_terms_r  <= '0;
    end else if (i_load) begin
      for (int power = 0; power <= RS_T; power++) begin
        lambda_terms_r[power] <= gf_mul(i_lambda[power], gf_alpha(X_FIRST * power));
      end
      for (int power = 0; power < RS_T; power++) begin
        omega_terms_r[power] <= gf_mul(i_omega[power], gf_alpha(X_FIRST * (power + OMEGA_SHIFT)));
      end
    end else if (i_step) begin
      for (int power = 0; power <= RS_T; power++) begin
        lambda_terms_r[power] <= gf_mul(lambda_terms_r[power], gf_alpha(power));
      end
      for (int power = 0; power < RS_T; power++) begin
        omega_terms_r[power] <= gf_mul(omega_terms_r[power], gf_alpha(power + OMEGA_SHIFT));
      end
    end
  end

  always_comb begin
    locator_sum = '0;
    odd_sum = '0;
    omega_sum = '0;
    for (int power = 0; power <= RS_T; power++) begin
      locator_sum = locator_sum ^ lambda_terms_r[power];
      if (power % 2 == 1) odd_sum = odd_sum ^ lambda_terms_r[power];
    end
    for (int power = 0; power < RS_T; power++) omega_sum = omega_sum ^ omega_terms_r[power];
  end

  // sums, inverse, product
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r <= 1'b0;
      stage2_valid_r <= 1'b0;
    end else if (i_step || stage1_valid_r || stage2_valid_r) begin
      stage1_valid_r <= i_step;
      stage2_valid_r <= stage1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_step) begin
      stage1_root_r  <= locator_sum == '0;
      stage1_odd_r   <= odd_sum;
      stage1_omega_r <= omega_sum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage1_valid_r) begin
      stage2_root_r    <= stage1_root_r;
      stage2_inverse_r <= GF_INVERSE[stage1_odd_r];
      stage2_omega_r   <= stage1_omega_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage2_valid_r) begin
      error_r <= stage2_root_r ? gf_mul(stage2_omega_r, stage2_inverse_r) : 8'h00;
    end
  end

  assign o_error = error_r;

endmodule
