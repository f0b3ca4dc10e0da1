module zk_vit_trace
  import zk_pkg::*;
  import zk_vit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // job from the acs engine
    input  logic                                   i_start,
    input  logic                                   i_start_bank,
    input  zk_vit_state_t                          i_start_state,
    input  zk_layer_e                              i_start_layer,
    input  logic             [VIT_SURV_ADDR_W-1:0] i_start_last_addr,
    input  zk_vit_byte_idx_t                       i_start_last_byte,
    input  logic                                   i_abort,
    output logic                                   o_idle,
    output zk_layer_e                              o_layer,

    // survivor banks, data one clock later
    output logic                       o_surv_read,
    output logic                       o_surv_bank,
    output logic [VIT_SURV_ADDR_W-1:0] o_surv_addr,
    input  logic [     VIT_STATES-1:0] i_surv_data,

    // output buffer half
    input  logic                   i_half_free,
    output logic                   o_claim,
    output logic                   o_byte_write,
    output zk_vit_byte_idx_t       o_byte_index,
    output logic             [7:0] o_byte_data,
    output logic                   o_commit
);

  typedef enum logic [1:0] {
    TB_IDLE,
    TB_CLAIM,
    TB_RUN
  } tb_state_e;

  tb_state_e state_r;
  logic bank_r;
  zk_layer_e layer_r;
  logic [VIT_SURV_ADDR_W-1:0] last_addr_r;
  zk_vit_byte_idx_t last_byte_r;
  logic [VIT_SURV_ADDR_W-1:0] read_addr_r;
  logic reading_r;
  logic land_r;
  logic [VIT_SURV_ADDR_W-1:0] land_addr_r;
  logic word_valid_r;
  logic [VIT_SURV_ADDR_W-1:0] word_addr_r;
  logic [VIT_STATES-1:0] word_r;
  zk_vit_state_t trace_state_r;
  logic [6:0] shift_r;
  logic decoded_bit;
  logic in_decoded;
  logic last_word;

  assign o_idle  = (state_r == TB_IDLE);
  assign o_layer = layer_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= TB_IDLE;
    end else if (i_abort) begin
      state_r <= TB_IDLE;
    end else begin
      case (state_r)
        TB_IDLE:  if (i_start) state_r <= TB_CLAIM;
        TB_CLAIM: if (i_half_free) state_r <= TB_RUN;
        TB_RUN:   if (last_word) state_r <= TB_IDLE;
        default:  state_r <= TB_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == TB_IDLE && i_start) begin
      bank_r      <= i_start_bank;
      layer_r     <= i_start_layer;
      last_addr_r <= i_start_last_addr;
      last_byte_r <= i_start_last_byte;
    end
  end

  assign o_claim = (state_r == TB_CLAIM) && i_half_free && !i_abort;

  // survivor reads from the last tail step down to step 0 of the decoded part
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      reading_r <= 1'b0;
    end else if (o_claim) begin
      reading_r <= 1'b1;
    end else if (reading_r && read_addr_r == '0) begin
      reading_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_claim) begin
      read_addr_r <= last_addr_r;
    end else if (reading_r) begin
      read_addr_r <= read_addr_r - 1'b1;
    end
  end

  assign o_surv_read = reading_r;
  assign o_surv_bank = bank_r;
  assign o_surv_addr = read_addr_r;

  // registered survivor word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      land_r       <= 1'b0;
      word_valid_r <= 1'b0;
    end else if (reading_r || land_r || word_valid_r) begin
      land_r       <= reading_r;
      word_valid_r <= land_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reading_r) begin
      land_addr_r <= read_addr_r;
    end
    if (land_r) begin
      word_addr_r <= land_addr_r;
      word_r      <= i_surv_data;
    end
  end

  // state recursion
  assign decoded_bit = trace_state_r[VIT_STATE_W-1];
  assign in_decoded  = (word_addr_r[VIT_SURV_ADDR_W-1:3] <= {1'b0, last_byte_r});
  assign last_word   = word_valid_r && (word_addr_r == '0);

  always_ff @(posedge i_clk) begin
    if (state_r == TB_IDLE && i_start) begin
      trace_state_r <= i_start_state;
    end else if (word_valid_r) begin
      trace_state_r <= {trace_state_r[VIT_STATE_W-2:0], word_r[trace_state_r]};
    end
  end

  // bytes come out last first, earliest step in bit 7
  always_ff @(posedge i_clk) begin
    if (word_valid_r && in_decoded) begin
      shift_r <= {decoded_bit, shift_r[6:1]};
    end
  end

  assign o_byte_write = word_valid_r && in_decoded && (word_addr_r[2:0] == 3'd0) && !i_abort;
  assign o_byte_index = word_addr_r[3+:VIT_BYTE_IDX_W];
  assign o_byte_data  = {decoded_bit, shift_r};
  assign o_commit     = last_word && !i_abort;

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle);
  a_words_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_valid_r |-> (state_r == TB_RUN));
`endif

endmodule
