// Bank words, lane rotation and shortened lanes of one base entry in one pass
module kl_layer_index
  import kl_pkg::*;
  import kl_layer_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG
    /* verilator lint_on UNUSEDPARAM */
) (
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

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [SumBits-1:0] position;
    logic [POS_BITS-1:0] wrapped;
    logic [SYM_IDX_BITS-1:0] vn;

    assign position = SumBits'(start) + SumBits'(lane);
    assign wrapped = position >= SumBits'(z) ? POS_BITS'(position - SumBits'(z)) : POS_BITS'(position);
    assign vn = column_base + SYM_IDX_BITS'(wrapped);
    assign shorten[lane] = vn >= info && vn < k;
  end

endmodule
