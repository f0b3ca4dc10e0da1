module zk_reset_mask #(
    parameter int WIDTH = 1
) (
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

`ifdef SYNTHESIS
  // one library gate per bit, so that logic optimization cannot merge the reset into
  // next-state logic that selects on the register's own unknown value at power-up
  for (genvar bit_index = 0; bit_index < WIDTH; bit_index++) begin : g_bit
    AND2x2_ASAP7_75t_R u_and (
        .A(i_rst_n),
        .B(i_data[bit_index]),
        .Y(o_data[bit_index])
    );
  end
`else
  assign o_data = i_data & {WIDTH{i_rst_n}};
`endif

endmodule
