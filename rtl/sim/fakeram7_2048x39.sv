module fakeram7_2048x39 (
    input  logic          clk,
    input  logic          ce_in,
    input  logic          we_in,
    input  logic [11-1:0] addr_in,
    input  logic [39-1:0] wd_in,
    output logic [39-1:0] rd_out
);

  logic [39-1:0] mem_r[2048];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_r[addr_in] <= wd_in;
    end
  end

  // output is undefined after a write or an idle cycle
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem_r[addr_in];
    end else begin
      rd_out <= 39'({
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      });
    end
  end

endmodule
