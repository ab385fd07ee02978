// Types, timing and helpers shared by the kl_layer sub-modules
package kl_layer_pkg;
  import kl_pkg::*;

  /* verilator lint_off UNUSEDPARAM */  // each sub-module uses only part of the package

  // Memory shapes
  localparam int unsigned VN_WORDS = MAX_N / LANES;
  localparam int unsigned WORD_BITS = $clog2(VN_WORDS);
  localparam int unsigned MSG_WORDS = DEC_SLOTS * VN_WORDS;
  localparam int unsigned MSG_ADDR_BITS = $clog2(MSG_WORDS);
  localparam int unsigned HALVES = MAX_COL_WEIGHT;
  localparam int unsigned PASS_BITS = $clog2(WORDS_PER_COL);
  localparam int unsigned Q_BITS = $clog2(WORDS_PER_COL + 1);
  localparam int unsigned DSLOT_BITS = $clog2(DEC_SLOTS);
  localparam int unsigned Z_BITS = $clog2(MAX_Z + 1);
  localparam int unsigned POS_BITS = $clog2(MAX_Z);
  localparam int unsigned E16_BITS = $clog2(MAX_ENTRIES * WORDS_PER_COL + 1);
  localparam int unsigned TAGS = 1 << PASS_TAG_BITS;
  localparam int unsigned MSG_BITS = $bits(kl_msg_t);
  localparam int unsigned LLR_WORD_BITS = $bits(kl_vn_llr_t);

  // Intrinsic contexts, two words of 32 costs a VN. A bit-LLR VN uses the low bits of its
  // first word.
  localparam int unsigned CTX_WORD_BITS = COST_VN_BITS / 2;
  localparam int unsigned CTX_RAM_WORDS = 2 * VN_WORDS;
  localparam int unsigned SLICE_COSTS = 4;
  localparam int unsigned SLICE_BITS = SLICE_COSTS * COST_BITS;
  localparam int unsigned HOLD_BITS = CTX_WORD_BITS - SLICE_BITS;
  localparam int unsigned HIGH_READ_GAP = CTX_WORD_BITS / SLICE_BITS;

  // at most 320 information symbols, at rate 5/6
  localparam int unsigned OUT_WORDS = (5 * MAX_N / 6 + LANES - 1) / LANES;
  localparam int unsigned OUT_ADDR_BITS = $clog2(OUT_WORDS);

  // pass timing in cycles after the reservation
  // Passes issue on 16-cycle boundaries, so every RAM access below keeps its own phase
  // within the edge slot.
  localparam int unsigned LEAD = 33;
  localparam int unsigned LLR_READ_AT = 3;
  localparam int unsigned MSG_READ_AT = 5;
  localparam int unsigned OUT_LLR_READ_AT = 17;
  localparam int unsigned OUT_MSG_READ_AT = 19;
  localparam int unsigned OUT_MSG_WRITE_AT = 21;
  localparam int unsigned OUT_DEC_WRITE_AT = 46;
  localparam int unsigned MSG_WRITE_AT = LEAD + OUT_MSG_WRITE_AT;
  localparam int unsigned DEC_WRITE_AT = LEAD + OUT_DEC_WRITE_AT;

  localparam int unsigned CD_BITS = 11;
  typedef logic [CTX_WORD_BITS-1:0] kl_ctx_word_t;
  typedef logic [CD_BITS-1:0] kl_cd_t;

  typedef logic [WORD_BITS-1:0] kl_word_t;
  typedef kl_word_t [LANES-1:0] kl_bank_addr_t;
  typedef logic [DSLOT_BITS-1:0] kl_dslot_t;
  typedef logic [MSG_ADDR_BITS-1:0] kl_msg_addr_t;

  // Entry of a decoder slot's table, rows sorted, with its message half and the block rows
  // of the column's other entries. upper marks the column's last entry in layer order,
  // whose pass writes the decision.
  typedef struct packed {
    logic [COL_BITS-1:0]   col;
    logic [SHIFT_BITS-1:0] shift;
    kl_sym_t               coef;
    kl_half_t              half;
    logic                  three;
    logic [ROW_BITS-1:0]   other_lo;
    logic [ROW_BITS-1:0]   other_hi;
    logic                  upper;
  } kl_link_t;

  // Job and code of a decoder slot
  typedef struct packed {
    kl_job_t                           job;
    logic [CTX_BITS-1:0]               ctx;
    logic                              costs;
    logic [ITER_BITS-1:0]              iter_limit;
    kl_cost_t                          offset;
    kl_cnp_kind_t                      kind;
    kl_addr_t                          out_addr;
    logic [Z_BITS-1:0]                 z;
    logic [Q_BITS-1:0]                 q;
    logic [COL_BITS:0]                 nb;
    logic [ROW_BITS:0]                 mb;
    logic [SYM_IDX_BITS-1:0]           k;
    logic [SYM_IDX_BITS-1:0]           info;
    logic [E16_BITS-1:0]               e16;
    logic [MAX_MB-1:0][RW_BITS-1:0]    row_weight;
    logic [MAX_MB-1:0][ENTRY_BITS-1:0] row_base;
  } kl_slot_cfg_t;

  // One row pass as issued
  typedef struct packed {
    kl_dslot_t                slot;
    logic [ROW_BITS-1:0]      layer;
    logic [PASS_BITS-1:0]     pass;
    logic [RW_BITS-1:0]       dc;
    kl_cnp_kind_t             kind;
    logic [ENTRY_BITS-1:0]    base;
    logic [PASS_TAG_BITS-1:0] tag;
  } kl_pass_t;

  // Bank word of column word (col, word). The packing fits every code with N <= 384 into
  // 24 words per bank whatever Z is, so the context writes need not know the code.
  function automatic kl_word_t kl_pack_word(logic [COL_BITS-1:0] col, logic [PASS_BITS-1:0] word);
    logic [WORD_BITS-1:0] c;
    c = WORD_BITS'(col);
    case (word)
      2'd0: return c;
      2'd1: return c + WORD_BITS'(12);
      2'd2: return c < WORD_BITS'(4) ? c + WORD_BITS'(8) : c + WORD_BITS'(16);
      default: begin
        if (c < WORD_BITS'(2)) return c + WORD_BITS'(6);
        if (c < WORD_BITS'(4)) return c + WORD_BITS'(16);
        return c + WORD_BITS'(18);
      end
    endcase
  endfunction

  // GF(64) product by shift and reduce
  function automatic kl_sym_t kl_gf_mul(kl_sym_t a, kl_sym_t b);
    logic [2*GF_BITS-2:0] wide;
    wide = '0;
    for (int unsigned bit_index = 0; bit_index < GF_BITS; bit_index++) begin
      if (b[bit_index]) wide = wide ^ ((2 * GF_BITS - 1)'(a) << bit_index);
    end
    for (int unsigned bit_index = 2 * GF_BITS - 2; bit_index >= GF_BITS; bit_index--) begin
      if (wide[bit_index])
        wide = wide ^ ((2 * GF_BITS - 1)'(KL_CFG.gf_poly) << (bit_index - GF_BITS));
    end
    return wide[GF_BITS-1:0];
  endfunction

  // First and last output start of a row of weight dc, counted from its first input beat.
  // The edge order differs between kinds, so we take the earliest and the latest edge. An
  // EMS row above EMS_MAX_RW never runs and gets 0.
  typedef logic [CD_BITS-1:0] kl_out_table_t[MAX_RW+1];

  function automatic logic kl_kind_takes(kl_cnp_kind_t kind, int unsigned dc);
    return dc >= KL_CFG.min_row_weight &&
        dc <= (kind == KL_CNP_TEMS ? KL_CFG.max_row_weight : KL_CFG.ems_max_row_weight);
  endfunction

  function automatic kl_out_table_t kl_first_out_table(kl_cnp_kind_t kind);
    kl_out_table_t table_out;
    for (int unsigned dc = 0; dc <= MAX_RW; dc++) begin
      table_out[dc] = '0;
      if (kl_kind_takes(kind, dc)) begin
        table_out[dc] = '1;
        for (int unsigned k = 0; k < dc; k++) begin
          if (kl_kind_out_start(kind, dc, k) < table_out[dc])
            table_out[dc] = CD_BITS'(kl_kind_out_start(kind, dc, k));
        end
      end
    end
    return table_out;
  endfunction

  function automatic kl_out_table_t kl_last_out_table(kl_cnp_kind_t kind);
    kl_out_table_t table_out;
    for (int unsigned dc = 0; dc <= MAX_RW; dc++) begin
      table_out[dc] = '0;
      if (kl_kind_takes(kind, dc)) begin
        for (int unsigned k = 0; k < dc; k++) begin
          if (kl_kind_out_start(kind, dc, k) > table_out[dc])
            table_out[dc] = CD_BITS'(kl_kind_out_start(kind, dc, k));
        end
      end
    end
    return table_out;
  endfunction

  // The front end reads a message half and an intrinsic context at fixed phases of every
  // edge slot, and the writeback's accesses follow the CNP output. EMS outputs start on
  // 16-cycle boundaries, T-EMS outputs tems_out_delay later, so this returns 0 when either
  // kind would put a writeback access on a front end read of the same single-port RAM. A
  // cost slot reads the second word of a context HIGH_READ_GAP cycles after the first, on
  // both paths.
  function automatic logic kl_ram_phases_apart();
    int unsigned out_phase [2];
    int unsigned back_read;
    out_phase[0] = 0;
    out_phase[1] = KL_CFG.tems_out_delay % MSG_LEN;
    if (HIGH_READ_GAP >= MSG_LEN) return 1'b0;
    for (int unsigned kind = 0; kind < 2; kind++) begin
      if ((LEAD + out_phase[kind] + OUT_MSG_WRITE_AT) % MSG_LEN == MSG_READ_AT % MSG_LEN ||
          (LEAD + out_phase[kind] + OUT_MSG_READ_AT) % MSG_LEN == MSG_READ_AT % MSG_LEN) begin
        return 1'b0;
      end
      for (int unsigned back_word = 0; back_word < 2; back_word++) begin
        back_read = LEAD + out_phase[kind] + OUT_LLR_READ_AT + back_word * HIGH_READ_GAP;
        for (int unsigned front_word = 0; front_word < 2; front_word++) begin
          if (back_read % MSG_LEN == (LLR_READ_AT + front_word * HIGH_READ_GAP) % MSG_LEN) begin
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  // Halves of the other entries of a column: the lower one is A unless the edge itself is
  // A, the higher one is C unless the edge itself is C. A weight-2 column has no second.
  function automatic kl_half_t kl_other_lo_half(kl_half_t half);
    return half == KL_HALF_A ? KL_HALF_B : KL_HALF_A;
  endfunction

  function automatic kl_half_t kl_other_hi_half(kl_half_t half);
    return half == KL_HALF_C ? KL_HALF_B : KL_HALF_C;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
