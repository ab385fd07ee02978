// Frame memories of the decoder: LLR contexts, messages and decisions
module kl_layer_mem
  import kl_pkg::*;
  import kl_layer_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  kl_ctx_wr_t                               ctx_wr,
    input  logic                                     ctx_wr_valid,
    input  logic                                     fe_llr_en,
    input  logic          [ CTX_BITS-1:0]            fe_llr_ctx,
    input  kl_bank_addr_t                            fe_llr_addr,
    output kl_vn_llr_t    [    LANES-1:0]            fe_llr_data,
    input  logic                                     be_llr_en,
    input  logic          [ CTX_BITS-1:0]            be_llr_ctx,
    input  kl_bank_addr_t                            be_llr_addr,
    output kl_vn_llr_t    [    LANES-1:0]            be_llr_data,
    input  logic                                     fe_msg_en,
    input  logic                                     fe_msg_en2,
    input  kl_dslot_t                                fe_msg_slot,
    input  kl_half_t                                 fe_msg_half,
    input  kl_half_t                                 fe_msg_half2,
    input  kl_bank_addr_t                            fe_msg_addr,
    output kl_msg_t       [    LANES-1:0]            fe_msg_data,
    output kl_msg_t       [    LANES-1:0]            fe_msg_data2,
    input  logic                                     be_msg_en,
    input  logic                                     be_msg_en2,
    input  kl_dslot_t                                be_msg_slot,
    input  kl_half_t                                 be_msg_half,
    input  kl_half_t                                 be_msg_half2,
    input  kl_bank_addr_t                            be_msg_addr,
    output kl_msg_t       [    LANES-1:0]            be_msg_data,
    output kl_msg_t       [    LANES-1:0]            be_msg_data2,
    input  logic                                     wr_msg_en,
    input  kl_dslot_t                                wr_msg_slot,
    input  kl_half_t                                 wr_msg_half,
    input  kl_bank_addr_t                            wr_msg_addr,
    input  kl_msg_t       [    LANES-1:0]            wr_msg_data,
    input  logic                                     dec_wr_en,
    input  kl_dslot_t                                dec_wr_slot,
    input  kl_bank_addr_t                            dec_wr_addr,
    input  kl_sym_t       [    LANES-1:0]            dec_wr_data,
    input  logic          [DEC_SLOTS-1:0]            dec_rd_en,
    input  kl_bank_addr_t [DEC_SLOTS-1:0]            dec_rd_addr,
    output kl_sym_t       [DEC_SLOTS-1:0][LANES-1:0] dec_rd_data
);

  typedef kl_msg_t [LANES-1:0] lanes_t;

  function automatic lanes_t pick_half(kl_msg_t [HALVES-1:0][LANES-1:0] words, kl_half_t half);
    case (half)
      KL_HALF_B: return words[1];
      KL_HALF_C: return words[2];
      default:   return words[0];
    endcase
  endfunction

  kl_bank_addr_t ctx_wr_addr;
  logic [BEAT_BITS-1:0] ctx_wr_rotation;
  logic [LANES-1:0] ctx_wr_shorten;
  logic unused_index;
  logic [CTX_BITS-1:0] fe_llr_ctx_q;
  logic [CTX_BITS-1:0] be_llr_ctx_q;
  kl_half_t fe_msg_half_q;
  kl_half_t fe_msg_half2_q;
  kl_half_t be_msg_half_q;
  kl_half_t be_msg_half2_q;
  kl_vn_llr_t [CONTEXTS-1:0][LANES-1:0] llr_rdata;
  kl_msg_t [HALVES-1:0][LANES-1:0] msg_rdata;
  logic [HALVES-1:0] fe_hits;
  logic [HALVES-1:0] be_hits;
  logic [HALVES-1:0] writes;

  // context write words
  kl_layer_index #(
      .Cfg(Cfg)
  ) u_ctx_wr_index (
      .clk     (clk),
      .col     (ctx_wr.col),
      .pass    (PASS_BITS'(ctx_wr.word)),
      .shift   ('0),
      .z       (Z_BITS'(MAX_Z)),
      .q       (Q_BITS'(WORDS_PER_COL)),
      .k       ('0),
      .info    ('0),
      .rotation(ctx_wr_rotation),
      .addr    (ctx_wr_addr),
      .shorten (ctx_wr_shorten)
  );

  assign unused_index = ^{ctx_wr_rotation, ctx_wr_shorten};

  always_ff @(posedge clk) begin
    if (fe_llr_en) fe_llr_ctx_q <= fe_llr_ctx;
    if (be_llr_en) be_llr_ctx_q <= be_llr_ctx;
    if (fe_msg_en) fe_msg_half_q <= fe_msg_half;
    if (fe_msg_en2) fe_msg_half2_q <= fe_msg_half2;
    if (be_msg_en) be_msg_half_q <= be_msg_half;
    if (be_msg_en2) be_msg_half2_q <= be_msg_half2;
  end

  // LLR contexts
  // A context write takes the port from a read, because only a dropped pass can still
  // read a context that is being loaded.
  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_ctx
    logic write;
    logic fe_hit;
    logic be_hit;

    assign write  = ctx_wr_valid && ctx_wr.ctx == CTX_BITS'(ctx);
    assign fe_hit = fe_llr_en && fe_llr_ctx == CTX_BITS'(ctx);
    assign be_hit = be_llr_en && be_llr_ctx == CTX_BITS'(ctx);

    for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
      kl_word_t addr;

      always_comb begin
        addr = be_llr_addr[bank];
        if (fe_hit) addr = fe_llr_addr[bank];
        if (write) addr = ctx_wr_addr[bank];
      end

      kl_ram_sp #(
          .Cfg  (Cfg),
          .Words(VN_WORDS),
          .Width(LLR_WORD_BITS)
      ) u_ram (
          .clk  (clk),
          .en   (write || fe_hit || be_hit),
          .we   (write),
          .addr (addr),
          .wdata(ctx_wr.llr[bank]),
          .rdata(llr_rdata[ctx][bank])
      );
    end
  end

  assign fe_llr_data = {1'b0, fe_llr_ctx_q} < (CTX_BITS + 1)'(CONTEXTS) ? llr_rdata[fe_llr_ctx_q] : '0;
  assign be_llr_data = {1'b0, be_llr_ctx_q} < (CTX_BITS + 1)'(CONTEXTS) ? llr_rdata[be_llr_ctx_q] : '0;

  // messages, halves A, B and C
  // A front or back read takes one or two halves, never the same one twice, and all of them
  // at one bank word.
  for (genvar half = 0; half < HALVES; half++) begin : g_half
    logic fe_hit;
    logic be_hit;
    logic write;

    assign fe_hit = fe_msg_en && fe_msg_half == kl_half_t'(half) ||
        fe_msg_en2 && fe_msg_half2 == kl_half_t'(half);
    assign be_hit = be_msg_en && be_msg_half == kl_half_t'(half) ||
        be_msg_en2 && be_msg_half2 == kl_half_t'(half);
    assign write = wr_msg_en && wr_msg_half == kl_half_t'(half);
    assign fe_hits[half] = fe_hit;
    assign be_hits[half] = be_hit;
    assign writes[half] = write;

    for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
      kl_dslot_t slot;
      kl_word_t word;
      kl_msg_addr_t addr;

      always_comb begin
        slot = be_msg_slot;
        word = be_msg_addr[bank];
        if (fe_hit) begin
          slot = fe_msg_slot;
          word = fe_msg_addr[bank];
        end
        if (write) begin
          slot = wr_msg_slot;
          word = wr_msg_addr[bank];
        end
      end

      assign addr = MSG_ADDR_BITS'(slot) * MSG_ADDR_BITS'(VN_WORDS) + MSG_ADDR_BITS'(word);

      kl_ram_sp #(
          .Cfg  (Cfg),
          .Words(MSG_WORDS),
          .Width(MSG_BITS)
      ) u_ram (
          .clk  (clk),
          .en   (write || fe_hit || be_hit),
          .we   (write),
          .addr (addr),
          .wdata(wr_msg_data[bank]),
          .rdata(msg_rdata[half][bank])
      );
    end
  end

  assign fe_msg_data  = pick_half(msg_rdata, fe_msg_half_q);
  assign fe_msg_data2 = pick_half(msg_rdata, fe_msg_half2_q);
  assign be_msg_data  = pick_half(msg_rdata, be_msg_half_q);
  assign be_msg_data2 = pick_half(msg_rdata, be_msg_half2_q);

  // decisions
  for (genvar slot = 0; slot < DEC_SLOTS; slot++) begin : g_dec
    for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
      kl_ram_1r1w #(
          .Cfg  (Cfg),
          .Words(VN_WORDS),
          .Width(GF_BITS)
      ) u_ram (
          .clk    (clk),
          .rd_en  (dec_rd_en[slot]),
          .rd_addr(dec_rd_addr[slot][bank]),
          .rd_data(dec_rd_data[slot][bank]),
          .wr_en  (dec_wr_en && dec_wr_slot == DSLOT_BITS'(slot)),
          .wr_addr(dec_wr_addr[bank]),
          .wr_data(dec_wr_data[bank])
      );
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fe_llr_en && be_llr_en && fe_llr_ctx == be_llr_ctx))
  else $error("kl_layer_mem: two reads of LLR context %0d in one cycle", fe_llr_ctx);

  assert property (@(posedge clk) disable iff (!rst_n)
      (!fe_llr_en || {1'b0, fe_llr_ctx} < (CTX_BITS + 1)'(CONTEXTS)) &&
      (!be_llr_en || {1'b0, be_llr_ctx} < (CTX_BITS + 1)'(CONTEXTS)) &&
      (!ctx_wr_valid || {1'b0, ctx_wr.ctx} < (CTX_BITS + 1)'(CONTEXTS)))
  else $error("kl_layer_mem: LLR context number past the last context");

  for (genvar half = 0; half < HALVES; half++) begin : g_half_check
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {fe_hits[half], be_hits[half], writes[half]}
    ))
    else $error("kl_layer_mem: two accesses to message half %0d in one cycle", half);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (!fe_msg_en2 || fe_msg_en && fe_msg_half2 != fe_msg_half) &&
      (!be_msg_en2 || be_msg_en && be_msg_half2 != be_msg_half))
  else $error("kl_layer_mem: second message read without the first or of the same half");

  assert property (@(posedge clk) disable iff (!rst_n)
      (!fe_msg_en || fe_msg_half <= KL_HALF_C) && (!fe_msg_en2 || fe_msg_half2 <= KL_HALF_C) &&
      (!be_msg_en || be_msg_half <= KL_HALF_C) && (!be_msg_en2 || be_msg_half2 <= KL_HALF_C) &&
      (!wr_msg_en || wr_msg_half <= KL_HALF_C))
  else $error("kl_layer_mem: message access to a half past C");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
