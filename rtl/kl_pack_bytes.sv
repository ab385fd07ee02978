// LSB-first packing of fixed-size pieces into DMA beats. Each piece is ORed in
// just above the bits already held, counted in 32-bit units, and a beat leaves
// from the bottom once it is full, or partly filled while flush is asserted.
// clear drops whatever is held and must come before the first piece of a job.
module kl_pack_bytes
  import kl_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned PieceBits = LANES * GF_BITS,
    parameter int unsigned BeatBits = DATA_BITS,
    parameter int unsigned UnitBits = 32
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 clear,
    input  logic                 piece_valid,
    output logic                 piece_ready,
    input  logic [PieceBits-1:0] piece,
    input  logic                 flush,
    output logic                 beat_valid,
    input  logic                 beat_ready,
    output logic [ BeatBits-1:0] beat
);

  localparam int unsigned PieceUnits = PieceBits / UnitBits;
  localparam int unsigned BeatUnits = BeatBits / UnitBits;
  localparam int unsigned HeldBits = BeatBits + PieceBits;
  localparam int unsigned FillBits = $clog2(HeldBits / UnitBits + 1);

  if (PieceBits % UnitBits != 0 || BeatBits % UnitBits != 0) begin : g_unit_check
    $error("kl_pack_bytes: pieces and beats must be whole units");
  end

  logic [HeldBits-1:0] held_q;
  logic [FillBits-1:0] fill_q;
  logic [FillBits-1:0] fill_popped;
  logic [FillBits-1:0] fill_after_pop;
  logic [HeldBits-1:0] held_kept;
  logic [HeldBits-1:0] held_popped;
  logic push;
  logic pop;

  // a piece is taken only while at most one beat is held, so it always fits
  assign piece_ready = fill_q <= FillBits'(BeatUnits);
  assign push = piece_valid && piece_ready;
  assign beat_valid = fill_q >= FillBits'(BeatUnits) || (flush && fill_q != '0);
  assign pop = beat_valid && beat_ready;
  assign fill_popped = fill_q >= FillBits'(BeatUnits) ? fill_q - FillBits'(BeatUnits) : '0;
  assign fill_after_pop = pop ? fill_popped : fill_q;
  assign beat = held_q[BeatBits-1:0];

  // Both outcomes of the pop are shifted from registers and pop picks one at the end,
  // because pop comes late through flush and beat_ready and the shift fans out wide.
  // Bits above the fill level stay 0, so a piece is simply ORed in.
  assign held_kept = held_q | (push ? HeldBits'(piece) << (UnitBits * int'(fill_q)) : '0);
  assign held_popped = (held_q >> BeatBits)
      | (push ? HeldBits'(piece) << (UnitBits * int'(fill_popped)) : '0);

  always_ff @(posedge clk) begin
    if (clear) begin
      held_q <= '0;
    end else if (pop || push) begin
      held_q <= pop ? held_popped : held_kept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (clear) begin
      fill_q <= '0;
    end else begin
      fill_q <= fill_after_pop + (push ? FillBits'(PieceUnits) : '0);
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !piece_valid && !pop)
  else $error("kl_pack_bytes: clear in the same cycle as a piece or a beat");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
