// Bank words, lane rotation and shortened lanes of one base entry in one pass
module kl_layer_index
  import kl_pkg::*;
  import kl_layer_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter bit StageShorten = 1'b0
) (
    input  logic                             clk,
    input  logic          [    COL_BITS-1:0] col,
    input  logic          [   PASS_BITS-1:0] pass,
    input  logic          [  SHIFT_BITS-1:0] shift,
    input  logic          [      Z_BITS-1:0] z,
    input  logic          [      Q_BITS-1:0] q,
    input  logic          [SYM_IDX_BITS-1:0] k,
    input  logic          [SYM_IDX_BITS-1:0] info,
    output logic          [   BEAT_BITS-1:0] rotation,
    output kl_bank_addr_t                    addr,
    output logic          [       LANES-1:0] shorten
);

  localparam int unsigned SumBits = POS_BITS + 1;

  logic [SumBits-1:0] sum;
  logic [POS_BITS-1:0] start;
  logic [PASS_BITS-1:0] high;
  logic [PASS_BITS-1:0] next;
  logic [LANES-1:0] wrapped_banks;
  logic [SYM_IDX_BITS-1:0] column_base;
  logic [POS_BITS-1:0] lane_start;
  logic [SYM_IDX_BITS-1:0] lane_base;
  logic [Z_BITS-1:0] lane_z;
  logic [SYM_IDX_BITS-1:0] lane_k;
  logic [SYM_IDX_BITS-1:0] lane_info;

  // first VN of the pass in the column
  assign sum = {pass, BEAT_BITS'(0)} + SumBits'(shift);
  assign start = sum >= SumBits'(z) ? POS_BITS'(sum - SumBits'(z)) : POS_BITS'(sum);
  assign rotation = start[BEAT_BITS-1:0];
  assign high = start[POS_BITS-1:BEAT_BITS];
  assign next = {1'b0, high} + 1'b1 == q ? '0 : high + 1'b1;

  // bank words
  // The banks below the rotation hold the pass's last VNs, which sit in the next word.
  assign wrapped_banks = (LANES'(1) << rotation) - 1'b1;

  for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
    assign addr[bank] = kl_pack_word(col, wrapped_banks[bank] ? next : high);
  end

  // shortened lanes
  assign column_base = SYM_IDX_BITS'(col) * SYM_IDX_BITS'(z);

  // A staged index gives the lane flags one cycle after the other outputs, because the
  // path from the slot's code through the 16 lane sums misses the clock in one cycle.
  if (StageShorten) begin : g_stage
    always_ff @(posedge clk) begin
      lane_start <= start;
      lane_base  <= column_base;
      lane_z     <= z;
      lane_k     <= k;
      lane_info  <= info;
    end
  end else begin : g_direct
    logic unused_clk;

    assign lane_start = start;
    assign lane_base  = column_base;
    assign lane_z     = z;
    assign lane_k     = k;
    assign lane_info  = info;
    assign unused_clk = clk;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [SumBits-1:0] position;
    logic [POS_BITS-1:0] wrapped;
    logic [SYM_IDX_BITS-1:0] vn;

    assign position = SumBits'(lane_start) + SumBits'(lane);
    assign wrapped = position >= SumBits'(lane_z) ? POS_BITS'(position - SumBits'(lane_z)) : POS_BITS'(position);
    assign vn = lane_base + SYM_IDX_BITS'(wrapped);
    assign shorten[lane] = vn >= lane_info && vn < lane_k;
  end

endmodule
