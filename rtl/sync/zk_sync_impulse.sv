module zk_sync_impulse
  import zk_sync_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_valid,
    input  logic [ POWER_W-1:0] i_power,
    input  logic                i_busy,
    input  logic [         7:0] i_threshold,
    output logic [ENERGY_W-1:0] o_average,
    output logic                o_flag,
    output logic                o_busy
);

  localparam int WARM_W = 5;
  localparam int LIMIT_W = ENERGY_W + 8;
  localparam int RELEARN_W = $clog2(RELEARN_BLOCKS);

  logic [BLOCK_LOG2-1:0] block_pos_r;
  logic [ENERGY_W-1:0] energy_r;
  logic last_r;
  logic check_r;
  logic [WARM_W-1:0] warm_r;
  logic [LIMIT_W-1:0] limit_r;
  logic flagged;
  logic [RELEARN_W-1:0] run_r;
  logic relearn;
  logic signed [ENERGY_W+1:0] step;

  // block energy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_pos_r <= '0;
      last_r      <= 1'b0;
    end else begin
      last_r <= i_valid && (block_pos_r == '1);
      if (i_valid) begin
        block_pos_r <= block_pos_r + BLOCK_LOG2'(1'b1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      energy_r <= (block_pos_r == '0) ? ENERGY_W'(i_power) : energy_r + ENERGY_W'(i_power);
    end
  end

  // H times the average before this block's update
  always_ff @(posedge i_clk) begin
    if (i_busy) begin
      limit_r <= LIMIT_W'(i_threshold) * LIMIT_W'(o_average);
    end
  end

  assign flagged = (warm_r == WARM_W'(unsigned'(WARM_BLOCKS))) &&
      (LIMIT_W'({energy_r, 4'b0000}) > limit_r);
  // a level change, not a burst, once every block of a long run is flagged
  assign relearn = (run_r == RELEARN_W'(unsigned'(RELEARN_BLOCKS - 1)));
  assign step = $signed((ENERGY_W + 2)'(energy_r) - (ENERGY_W + 2)'(o_average)) >>> AVG_SHIFT;

  // running average
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_average <= '0;
      warm_r    <= '0;
      o_flag    <= 1'b0;
      check_r   <= 1'b0;
      run_r     <= '0;
    end else begin
      check_r <= i_valid;
      if (check_r) begin
        o_flag <= last_r && flagged;
      end
      if (last_r) begin
        if (warm_r == '0 || (flagged && relearn)) begin
          o_average <= energy_r;
        end else if (!flagged) begin
          o_average <= $unsigned(ENERGY_W'($signed((ENERGY_W + 2)'(o_average)) + step));
        end
        if (flagged && !relearn) begin
          run_r <= run_r + RELEARN_W'(1'b1);
        end else begin
          run_r <= '0;
        end
        if (warm_r != WARM_W'(unsigned'(WARM_BLOCKS))) begin
          warm_r <= warm_r + WARM_W'(1'b1);
        end
      end
    end
  end

  assign o_busy = check_r || last_r;

endmodule
