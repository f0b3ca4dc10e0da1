module m07_harness
  import zk_pkg::*;
  import zk_vit_pkg::*;
(
    input logic i_clk,

    // free inputs shared by both copies
    input logic                                   i_rst_n,
    input logic                                   i_start,
    input logic                                   i_start_bank,
    input zk_vit_state_t                          i_start_state,
    input zk_layer_e                              i_start_layer,
    input logic             [VIT_SURV_ADDR_W-1:0] i_start_last_addr,
    input zk_vit_byte_idx_t                       i_start_last_byte,
    input logic                                   i_abort,
    input logic             [     VIT_STATES-1:0] i_surv_data,
    input logic                                   i_half_free
);

  // reset in the first cycle
  logic started_r = 1'b0;
  always_ff @(posedge i_clk) started_r <= 1'b1;

  logic gold_idle;
  logic mutant_idle;
  zk_layer_e gold_layer;
  zk_layer_e mutant_layer;
  logic gold_surv_read;
  logic mutant_surv_read;
  logic gold_surv_bank;
  logic mutant_surv_bank;
  logic [VIT_SURV_ADDR_W-1:0] gold_surv_addr;
  logic [VIT_SURV_ADDR_W-1:0] mutant_surv_addr;
  logic gold_claim;
  logic mutant_claim;
  logic gold_byte_write;
  logic mutant_byte_write;
  zk_vit_byte_idx_t gold_byte_index;
  zk_vit_byte_idx_t mutant_byte_index;
  logic [7:0] gold_byte_data;
  logic [7:0] mutant_byte_data;
  logic gold_commit;
  logic mutant_commit;

  zk_vit_trace u_gold (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (i_start),
      .i_start_bank     (i_start_bank),
      .i_start_state    (i_start_state),
      .i_start_layer    (i_start_layer),
      .i_start_last_addr(i_start_last_addr),
      .i_start_last_byte(i_start_last_byte),
      .i_abort          (i_abort),
      .o_idle           (gold_idle),
      .o_layer          (gold_layer),
      .o_surv_read      (gold_surv_read),
      .o_surv_bank      (gold_surv_bank),
      .o_surv_addr      (gold_surv_addr),
      .i_surv_data      (i_surv_data),
      .i_half_free      (i_half_free),
      .o_claim          (gold_claim),
      .o_byte_write     (gold_byte_write),
      .o_byte_index     (gold_byte_index),
      .o_byte_data      (gold_byte_data),
      .o_commit         (gold_commit)
  );

  // the script retypes this instance to the mutated copy
  zk_vit_trace u_mutant (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (i_start),
      .i_start_bank     (i_start_bank),
      .i_start_state    (i_start_state),
      .i_start_layer    (i_start_layer),
      .i_start_last_addr(i_start_last_addr),
      .i_start_last_byte(i_start_last_byte),
      .i_abort          (i_abort),
      .o_idle           (mutant_idle),
      .o_layer          (mutant_layer),
      .o_surv_read      (mutant_surv_read),
      .o_surv_bank      (mutant_surv_bank),
      .o_surv_addr      (mutant_surv_addr),
      .i_surv_data      (i_surv_data),
      .i_half_free      (i_half_free),
      .o_claim          (mutant_claim),
      .o_byte_write     (mutant_byte_write),
      .o_byte_index     (mutant_byte_index),
      .o_byte_data      (mutant_byte_data),
      .o_commit         (mutant_commit)
  );

  // zk_vit starts a traceback only while the unit is idle (trace_start includes trace_idle); the
  // proof covers whole blocks, the shorter last blocks of an ended stream are left to simulation
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_start) assume (i_start_last_addr == 11'd1087 && i_start_last_byte == 7'd127);
`ifndef M07_SANITY
    if (i_start) assume (gold_idle);
`endif
  end

  // layer and bank are loaded at the start and read only during a job, the survivor address only
  // with a read, and the output buffer stores index and data only with a byte write
  always_ff @(posedge i_clk) begin
    if (started_r) begin
      assert (gold_idle == mutant_idle);
      assert (gold_idle || gold_layer == mutant_layer);
      assert (gold_surv_read == mutant_surv_read);
      assert (gold_idle || gold_surv_bank == mutant_surv_bank);
      assert (!gold_surv_read || gold_surv_addr == mutant_surv_addr);
      assert (gold_claim == mutant_claim);
      assert (gold_byte_write == mutant_byte_write);
      assert (!gold_byte_write || gold_byte_index == mutant_byte_index);
      assert (!gold_byte_write || gold_byte_data == mutant_byte_data);
      assert (gold_commit == mutant_commit);
    end
  end

endmodule
