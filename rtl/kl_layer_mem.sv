// Frame memories of the decoder: intrinsic contexts, messages and decisions. A context
// holds bit LLRs or symbol costs, as the start of its load tagged it. Bit LLRs arrive a
// column word of 16 VNs at a time with no ready, symbol costs one VN at a time through a
// port with back-pressure that adds a repeated VN's costs onto the stored ones. Every read
// port registers its selects per bank, decoded, and the zero flag of a cost context one cycle
// ahead, so that the read data reaches the outputs through one AND-OR level.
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
    input  kl_ctx_start_t                            ctx_start,
    input  kl_cost_wr_t                              cost_wr,
    input  logic                                     cost_wr_valid,
    output logic                                     cost_wr_ready,
    output logic                                     cost_wr_idle,
    output logic          [ CONTEXTS-1:0]            ctx_costs,
    input  logic                                     fe_llr_en,
    input  logic                                     fe_llr_high,
    input  logic                                     fe_llr_costs,
    input  logic          [ CTX_BITS-1:0]            fe_llr_ctx,
    input  kl_bank_addr_t                            fe_llr_addr,
    output kl_ctx_word_t  [    LANES-1:0]            fe_llr_data,
    input  logic                                     be_llr_en,
    input  logic                                     be_llr_high,
    input  logic                                     be_llr_costs,
    input  logic          [ CTX_BITS-1:0]            be_llr_ctx,
    input  kl_bank_addr_t                            be_llr_addr,
    output kl_ctx_word_t  [    LANES-1:0]            be_llr_data,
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

  localparam int unsigned CtxSlots = 1 << CTX_BITS;
  localparam int unsigned WordSlots = 1 << WORD_BITS;

  typedef logic [CTX_WORD_BITS/COST_BITS-1:0][COST_BITS-1:0] word_costs_t;

  typedef enum logic [2:0] {
    COST_IDLE,
    COST_READ_LOW,
    COST_READ_HIGH,
    COST_WRITE_LOW,
    COST_WRITE_HIGH
  } cost_state_e;

  // per label, saturating at the top cost
  function automatic kl_ctx_word_t add_costs(kl_ctx_word_t stored, kl_ctx_word_t arriving);
    word_costs_t stored_costs;
    word_costs_t arriving_costs;
    word_costs_t sum_costs;
    logic [COST_BITS:0] sum;
    stored_costs   = stored;
    arriving_costs = arriving;
    for (int label = 0; label < CTX_WORD_BITS / COST_BITS; label++) begin
      sum = {1'b0, stored_costs[label]} + {1'b0, arriving_costs[label]};
      sum_costs[label] = sum[COST_BITS] ? COST_BITS'(COST_MAX) : sum[COST_BITS-1:0];
    end
    return sum_costs;
  endfunction

  // zero flag of one bank word after this cycle's load start and cost write
  function automatic logic next_zero(logic [CtxSlots-1:0] costs,
                                     logic [CtxSlots-1:0][WordSlots-1:0] written,
                                     logic [CTX_BITS-1:0] ctx, kl_word_t word, kl_ctx_start_t start,
                                     logic set, logic [CTX_BITS-1:0] set_ctx, kl_word_t set_word);
    logic known;
    logic start_hit;
    logic set_hit;
    logic written_flag;
    logic costs_flag;
    known = {1'b0, ctx} < (CTX_BITS + 1)'(CONTEXTS);
    start_hit = known && start.valid && start.ctx == ctx;
    set_hit = known && {1'b0, word} < (WORD_BITS + 1)'(VN_WORDS) && set && set_ctx == ctx &&
        set_word == word;
    written_flag = set_hit || !(start_hit && start.costs) && written[ctx][word];
    costs_flag = start_hit ? start.costs : costs[ctx];
    return costs_flag && !written_flag;
  endfunction

  // a half past C reads half A
  function automatic logic [HALVES-1:0] decode_half(kl_half_t half);
    decode_half = '0;
    case (half)
      KL_HALF_B: decode_half[1] = 1'b1;
      KL_HALF_C: decode_half[2] = 1'b1;
      default:   decode_half[0] = 1'b1;
    endcase
  endfunction

  kl_bank_addr_t ctx_wr_addr;
  logic [BEAT_BITS-1:0] ctx_wr_rotation;
  logic [LANES-1:0] ctx_wr_shorten;
  logic unused_index;
  logic [CTX_BITS-1:0] fe_llr_ctx_q;
  logic [CTX_BITS-1:0] be_llr_ctx_q;
  kl_bank_addr_t fe_llr_addr_q;
  kl_bank_addr_t be_llr_addr_q;
  logic [CTX_BITS-1:0] fe_llr_ctx_next;
  logic [CTX_BITS-1:0] be_llr_ctx_next;
  kl_bank_addr_t fe_llr_addr_next;
  kl_bank_addr_t be_llr_addr_next;
  logic [LANES-1:0][CONTEXTS-1:0] fe_llr_sel_q;
  logic [LANES-1:0][CONTEXTS-1:0] be_llr_sel_q;
  logic [LANES-1:0] fe_zero_d;
  logic [LANES-1:0] be_zero_d;
  logic [LANES-1:0] fe_zero_q;
  logic [LANES-1:0] be_zero_q;
  kl_half_t fe_msg_half_q;
  kl_half_t fe_msg_half2_q;
  kl_half_t be_msg_half_q;
  kl_half_t be_msg_half2_q;
  kl_half_t fe_msg_half_next;
  kl_half_t fe_msg_half2_next;
  kl_half_t be_msg_half_next;
  kl_half_t be_msg_half2_next;
  logic [LANES-1:0][HALVES-1:0] fe_msg_sel_q;
  logic [LANES-1:0][HALVES-1:0] fe_msg_sel2_q;
  logic [LANES-1:0][HALVES-1:0] be_msg_sel_q;
  logic [LANES-1:0][HALVES-1:0] be_msg_sel2_q;
  kl_ctx_word_t [CONTEXTS-1:0][LANES-1:0] llr_rdata;
  kl_msg_t [HALVES-1:0][LANES-1:0] msg_rdata;
  logic [HALVES-1:0] fe_hits;
  logic [HALVES-1:0] be_hits;
  logic [HALVES-1:0] writes;

  // context tags and written flags
  logic [CONTEXTS-1:0] costs_q;
  logic [CONTEXTS-1:0][LANES-1:0][VN_WORDS-1:0] written_q;
  logic [CtxSlots-1:0] costs_pad;
  logic [CtxSlots-1:0][LANES-1:0][WordSlots-1:0] written_pad;

  // cost load
  cost_state_e cost_state_q;
  logic cost_accept;
  kl_word_t cost_word;
  logic cost_seen;
  logic cost_add_q;
  logic [CTX_BITS-1:0] cost_ctx_q;
  logic [BEAT_BITS-1:0] cost_bank_q;
  kl_word_t cost_word_q;
  kl_ctx_word_t [1:0] cost_q;
  logic [CONTEXTS-1:0][LANES-1:0] cost_sel_q;
  kl_ctx_word_t cost_rdata;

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

  // read selects
  // Every bank has its own copy of each select, decoded from the next value of the port's
  // register, so that a read's enable and context or half inputs load two flops each
  // rather than one per bank. A context number past the last context selects no context,
  // so its word reads as zero.
  assign fe_llr_ctx_next = fe_llr_en ? fe_llr_ctx : fe_llr_ctx_q;
  assign be_llr_ctx_next = be_llr_en ? be_llr_ctx : be_llr_ctx_q;
  assign fe_llr_addr_next = fe_llr_en ? fe_llr_addr : fe_llr_addr_q;
  assign be_llr_addr_next = be_llr_en ? be_llr_addr : be_llr_addr_q;
  assign fe_msg_half_next = fe_msg_en ? fe_msg_half : fe_msg_half_q;
  assign fe_msg_half2_next = fe_msg_en2 ? fe_msg_half2 : fe_msg_half2_q;
  assign be_msg_half_next = be_msg_en ? be_msg_half : be_msg_half_q;
  assign be_msg_half2_next = be_msg_en2 ? be_msg_half2 : be_msg_half2_q;

  always_ff @(posedge clk) begin
    fe_llr_ctx_q   <= fe_llr_ctx_next;
    be_llr_ctx_q   <= be_llr_ctx_next;
    fe_llr_addr_q  <= fe_llr_addr_next;
    be_llr_addr_q  <= be_llr_addr_next;
    fe_msg_half_q  <= fe_msg_half_next;
    fe_msg_half2_q <= fe_msg_half2_next;
    be_msg_half_q  <= be_msg_half_next;
    be_msg_half2_q <= be_msg_half2_next;
    for (int bank = 0; bank < LANES; bank++) begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        fe_llr_sel_q[bank][ctx] <= fe_llr_ctx_next == CTX_BITS'(ctx);
        be_llr_sel_q[bank][ctx] <= be_llr_ctx_next == CTX_BITS'(ctx);
      end
      fe_msg_sel_q[bank]  <= decode_half(fe_msg_half_next);
      fe_msg_sel2_q[bank] <= decode_half(fe_msg_half2_next);
      be_msg_sel_q[bank]  <= decode_half(be_msg_half_next);
      be_msg_sel2_q[bank] <= decode_half(be_msg_half2_next);
    end
  end

  // context tags and written flags
  // A cost load marks its context unwritten at its start, so that a VN it never writes
  // reads as 64 zero costs without a clear of the RAM.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      costs_q   <= '0;
      written_q <= '0;
    end else begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (ctx_start.valid && ctx_start.ctx == CTX_BITS'(ctx)) begin
          costs_q[ctx] <= ctx_start.costs;
          if (ctx_start.costs) written_q[ctx] <= '0;
        end
        for (int bank = 0; bank < LANES; bank++) begin
          for (int word = 0; word < VN_WORDS; word++) begin
            if (cost_accept && cost_wr.ctx == CTX_BITS'(ctx) && cost_wr.lane == BEAT_BITS'(bank) &&
                cost_word == WORD_BITS'(word)) begin
              written_q[ctx][bank][word] <= 1'b1;
            end
          end
        end
      end
    end
  end

  assign ctx_costs = costs_q;

  // The tags and flags are read through copies padded with zeros to powers of two, so
  // that no index can pass their end.
  always_comb begin
    costs_pad   = '0;
    written_pad = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      costs_pad[ctx] = costs_q[ctx];
      for (int bank = 0; bank < LANES; bank++) begin
        written_pad[ctx][bank] = WordSlots'(written_q[ctx][bank]);
      end
    end
  end

  // zero flags
  // A bit-LLR word is never zeroed, because its context's flags are left as they were.
  // Each flag is registered from the tags and flags as this cycle's load start and cost
  // write leave them, so it equals the lookup of the registered read in every cycle, also
  // while a port holds its read or its context is being loaded. The lookups of the new
  // and the held read are both made and the read enable picks one, because the enables
  // already load the RAM enables of every bank.
  for (genvar bank = 0; bank < LANES; bank++) begin : g_zero
    logic [CtxSlots-1:0][WordSlots-1:0] written;
    logic set;

    for (genvar ctx = 0; ctx < CtxSlots; ctx++) begin : g_ctx
      assign written[ctx] = written_pad[ctx][bank];
    end

    assign set = cost_accept && cost_wr.lane == BEAT_BITS'(bank);

    assign fe_zero_d[bank] = fe_llr_en ? next_zero(
        costs_pad, written, fe_llr_ctx, fe_llr_addr[bank], ctx_start, set, cost_wr.ctx, cost_word
    ) : next_zero(
        costs_pad,
        written,
        fe_llr_ctx_q,
        fe_llr_addr_q[bank],
        ctx_start,
        set,
        cost_wr.ctx,
        cost_word
    );
    assign be_zero_d[bank] = be_llr_en ? next_zero(
        costs_pad, written, be_llr_ctx, be_llr_addr[bank], ctx_start, set, cost_wr.ctx, cost_word
    ) : next_zero(
        costs_pad,
        written,
        be_llr_ctx_q,
        be_llr_addr_q[bank],
        ctx_start,
        set,
        cost_wr.ctx,
        cost_word
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_zero_q <= '0;
      be_zero_q <= '0;
    end else begin
      fe_zero_q <= fe_zero_d;
      be_zero_q <= be_zero_d;
    end
  end

  // cost load
  // A VN written before in this load is read, summed and written back, which takes four
  // cycles against two for its first write.
  assign cost_word = kl_pack_word(cost_wr.col, PASS_BITS'(cost_wr.word));
  assign cost_seen = written_pad[cost_wr.ctx][cost_wr.lane][cost_word];
  assign cost_wr_ready = cost_state_q == COST_IDLE || cost_state_q == COST_WRITE_HIGH;
  assign cost_wr_idle = cost_state_q == COST_IDLE;
  assign cost_accept = cost_wr_valid && cost_wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cost_state_q <= COST_IDLE;
      cost_sel_q   <= '0;
    end else begin
      case (cost_state_q)
        COST_READ_LOW:  cost_state_q <= COST_READ_HIGH;
        COST_READ_HIGH: cost_state_q <= COST_WRITE_LOW;
        COST_WRITE_LOW: cost_state_q <= COST_WRITE_HIGH;
        default: begin
          cost_state_q <= COST_IDLE;
          cost_sel_q   <= '0;
          if (cost_accept) begin
            cost_state_q <= cost_seen ? COST_READ_LOW : COST_WRITE_LOW;
            for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
              for (int bank = 0; bank < LANES; bank++) begin
                cost_sel_q[ctx][bank] <= cost_wr.ctx == CTX_BITS'(ctx) && cost_wr.lane == BEAT_BITS'(bank);
              end
            end
          end
        end
      endcase
    end
  end

  always_comb begin
    cost_rdata = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      for (int bank = 0; bank < LANES; bank++) begin
        if (cost_sel_q[ctx][bank]) cost_rdata = cost_rdata | llr_rdata[ctx][bank];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cost_accept) begin
      cost_add_q  <= cost_seen;
      cost_ctx_q  <= cost_wr.ctx;
      cost_bank_q <= cost_wr.lane;
      cost_word_q <= cost_word;
      cost_q      <= cost_wr.cost;
    end else begin
      if (cost_state_q == COST_READ_HIGH) cost_q[0] <= add_costs(cost_rdata, cost_q[0]);
      if (cost_state_q == COST_WRITE_LOW && cost_add_q)
        cost_q[1] <= add_costs(cost_rdata, cost_q[1]);
    end
  end

  // intrinsic contexts
  // A context write takes the port from a read, because only a dropped pass can still
  // read a context that is being loaded. The front end and the writeback never read in
  // the same cycle, so every context takes its read address from the one that reads,
  // which keeps the context numbers off the RAM address path.
  logic [LANES-1:0][WORD_BITS:0] read_addr;
  logic [WORD_BITS:0] cost_addr;

  for (genvar bank = 0; bank < LANES; bank++) begin : g_read_addr
    assign read_addr[bank] = fe_llr_en ? {fe_llr_addr[bank], fe_llr_high} :
        {be_llr_addr[bank], be_llr_high};
  end

  assign cost_addr = {
    cost_word_q, cost_state_q == COST_READ_HIGH || cost_state_q == COST_WRITE_HIGH
  };

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_ctx
    logic write;
    logic fe_hit;
    logic be_hit;

    assign write  = ctx_wr_valid && ctx_wr.ctx == CTX_BITS'(ctx);
    assign fe_hit = fe_llr_en && fe_llr_ctx == CTX_BITS'(ctx);
    assign be_hit = be_llr_en && be_llr_ctx == CTX_BITS'(ctx);

    for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
      logic cost_hit;
      logic cost_write;
      logic [WORD_BITS:0] addr;
      kl_ctx_word_t wdata;

      assign cost_hit = cost_state_q != COST_IDLE && cost_ctx_q == CTX_BITS'(ctx) &&
          cost_bank_q == BEAT_BITS'(bank);
      assign cost_write = cost_hit &&
          (cost_state_q == COST_WRITE_LOW || cost_state_q == COST_WRITE_HIGH);

      always_comb begin
        addr = read_addr[bank];
        if (cost_hit) addr = cost_addr;
        if (write) addr = {ctx_wr_addr[bank], 1'b0};
      end

      always_comb begin
        wdata = cost_state_q == COST_WRITE_HIGH ? cost_q[1] : cost_q[0];
        if (write) wdata = CTX_WORD_BITS'(ctx_wr.llr[bank]);
      end

      kl_ram_sp #(
          .Cfg  (Cfg),
          .Words(CTX_RAM_WORDS),
          .Width(CTX_WORD_BITS)
      ) u_ram (
          .clk  (clk),
          .en   (write || cost_hit || fe_hit || be_hit),
          .we   (write || cost_write),
          .addr (addr),
          .wdata(wdata),
          .rdata(llr_rdata[ctx][bank])
      );
    end
  end

  // context reads
  always_comb begin
    fe_llr_data = '0;
    be_llr_data = '0;
    for (int bank = 0; bank < LANES; bank++) begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (fe_llr_sel_q[bank][ctx] && !fe_zero_q[bank])
          fe_llr_data[bank] = fe_llr_data[bank] | llr_rdata[ctx][bank];
        if (be_llr_sel_q[bank][ctx] && !be_zero_q[bank])
          be_llr_data[bank] = be_llr_data[bank] | llr_rdata[ctx][bank];
      end
    end
  end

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

  // message reads
  always_comb begin
    fe_msg_data  = '0;
    fe_msg_data2 = '0;
    be_msg_data  = '0;
    be_msg_data2 = '0;
    for (int bank = 0; bank < LANES; bank++) begin
      for (int half = 0; half < HALVES; half++) begin
        if (fe_msg_sel_q[bank][half]) fe_msg_data[bank] = fe_msg_data[bank] | msg_rdata[half][bank];
        if (fe_msg_sel2_q[bank][half])
          fe_msg_data2[bank] = fe_msg_data2[bank] | msg_rdata[half][bank];
        if (be_msg_sel_q[bank][half]) be_msg_data[bank] = be_msg_data[bank] | msg_rdata[half][bank];
        if (be_msg_sel2_q[bank][half])
          be_msg_data2[bank] = be_msg_data2[bank] | msg_rdata[half][bank];
      end
    end
  end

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
  else $error("kl_layer_mem: two reads of intrinsic context %0d in one cycle", fe_llr_ctx);

  assert property (@(posedge clk) disable iff (!rst_n) !(fe_llr_en && be_llr_en))
  else $error("kl_layer_mem: front end and writeback read intrinsic contexts in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      (!fe_llr_en || {1'b0, fe_llr_ctx} < (CTX_BITS + 1)'(CONTEXTS)) &&
      (!be_llr_en || {1'b0, be_llr_ctx} < (CTX_BITS + 1)'(CONTEXTS)) &&
      (!ctx_wr_valid || {1'b0, ctx_wr.ctx} < (CTX_BITS + 1)'(CONTEXTS)) &&
      (!cost_wr_valid || {1'b0, cost_wr.ctx} < (CTX_BITS + 1)'(CONTEXTS)) &&
      (!ctx_start.valid || {1'b0, ctx_start.ctx} < (CTX_BITS + 1)'(CONTEXTS)))
  else $error("kl_layer_mem: intrinsic context number past the last context");

  assert property (@(posedge clk) disable iff (!rst_n)
      (!fe_llr_en || fe_llr_costs == costs_pad[fe_llr_ctx]) &&
      (!be_llr_en || be_llr_costs == costs_pad[be_llr_ctx]))
  else $error("kl_layer_mem: read of a context in the other kind than its load tagged it");

  assert property (@(posedge clk) disable iff (!rst_n)
      (!fe_llr_en || !fe_llr_high || fe_llr_costs) && (!be_llr_en || !be_llr_high || be_llr_costs))
  else $error("kl_layer_mem: second word read for a bit-LLR slot");

  assert property (@(posedge clk) disable iff (!rst_n)
      cost_wr_valid && !cost_wr_ready |=> cost_wr_valid && $stable(
      cost_wr
  ))
  else $error("kl_layer_mem: cost write changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      !(ctx_wr_valid && cost_state_q != COST_IDLE && ctx_wr.ctx == cost_ctx_q) &&
      !(ctx_wr_valid && cost_wr_valid && ctx_wr.ctx == cost_wr.ctx))
  else $error("kl_layer_mem: bit-LLR and cost writes to context %0d at once", ctx_wr.ctx);

  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_start.valid |-> !(cost_wr_valid && cost_wr.ctx == ctx_start.ctx) &&
      !(cost_state_q != COST_IDLE && cost_ctx_q == ctx_start.ctx))
  else $error("kl_layer_mem: load of context %0d started under a cost write", ctx_start.ctx);

  assert property (@(posedge clk) disable iff (!rst_n)
      cost_wr_valid |-> costs_pad[cost_wr.ctx] && {1'b0, cost_wr.col} < (COL_BITS + 1)'(MAX_NB))
  else
    $error("kl_layer_mem: cost write to context %0d, which is not tagged for costs", cost_wr.ctx);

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
