// HARQ slots and the commit stage. A slot word holds the 96 LLRs of 16 buffer
// VNs, six staging words. After a good fetch we copy (NEW) or add (COMBINE) the
// staging buffer into the slot one word at a time. Then each 16-VN word of the
// LLR context is taken from two slot words, turned past the punctured VNs (and,
// in parity columns, the shortened ones). After reset we first write zeros to
// every slot word, one a cycle, and take no job until that is done.
module kl_ratematch_softbuf
  import kl_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter type load_req_t = kl_load_req_t,
    parameter type load_rsp_t = kl_load_rsp_t,
    localparam int unsigned StageWords = MAX_BUF_LEN / LANES,
    localparam int unsigned StageWordBits = $clog2(StageWords)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  kl_code_table_t                     codes,
    input  load_req_t                          job,
    input  kl_status_t                         job_status,
    input  logic                               job_valid,
    output logic                               job_ready,
    /* verilator lint_off SYMRSVDWORD */  // abort is the pipeline's name for the signal
    input  kl_abort_t                          abort,
    /* verilator lint_on SYMRSVDWORD */
    input  kl_slot_inv_t                       slot_inv,
    output logic           [   HARQ_SLOTS-1:0] slot_valid,
    output logic                               stage_busy,
    output logic                               stage_rd_en,
    output logic           [StageWordBits-1:0] stage_rd_word,
    input  kl_llr_t        [        LANES-1:0] stage_rd_llr,
    output kl_ctx_start_t                      ctx_start,
    output kl_ctx_wr_t                         ctx_wr,
    output logic                               ctx_wr_valid,
    output load_rsp_t                          load_rsp,
    output logic                               load_rsp_valid,
    input  logic                               load_rsp_ready,
    output logic                               busy
);

  localparam int unsigned Parts = GF_BITS;
  localparam int unsigned PartBits = $clog2(Parts);
  localparam int unsigned SlotWords = MAX_N / LANES;
  localparam int unsigned SlotWordBits = $clog2(SlotWords);
  localparam int unsigned RamWords = HARQ_SLOTS * SlotWords;
  localparam int unsigned RamAddrBits = $clog2(RamWords);
  localparam int unsigned PartWidth = LANES * LLR_BITS;
  localparam int unsigned VnWidth = GF_BITS * LLR_BITS;
  localparam int unsigned Width = Parts * PartWidth;
  localparam int unsigned VnBits = SYM_IDX_BITS + 1;
  localparam int unsigned ColWords = WORDS_PER_COL;
  localparam int unsigned ColWordBits = $clog2(ColWords);
  localparam int unsigned LaneBits = $clog2(LANES);

  typedef logic signed [VnBits:0] signed_vn_t;
  typedef logic [VnBits-1:0] vn_t;
  typedef logic signed [LLR_BITS:0] sum_t;

  typedef enum logic [2:0] {
    CLEAR,
    IDLE,
    SETUP,
    COMBINE,
    CONTEXT,
    RESPOND
  } state_t;

  state_t state_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the address and length only matter to the fetch
  load_req_t job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  kl_status_t status_q;
  logic aborted_q;
  logic combined_q;
  logic [HARQ_SLOTS-1:0] slot_valid_q;

  // code geometry, in VNs
  logic [COL_BITS:0] nb_q;
  logic [ColWordBits:0] col_words_q;
  vn_t punct_q;
  vn_t shorten_q;
  vn_t info_end_q;
  vn_t short_end_q;
  logic [SlotWordBits:0] slot_words_q;
  logic [SlotWordBits-1:0] last_word_q;
  logic [LaneBits-1:0] tail_q;
  logic [PartBits+LaneBits-1:0] tail_llrs_q;
  logic merge_q;
  logic [RamAddrBits-1:0] base_q;

  // combine pass
  logic reading_q;
  logic [StageWordBits-1:0] stage_word_q;
  logic [PartBits-1:0] part_q;
  logic [SlotWordBits-1:0] slot_word_q;
  logic [RamAddrBits-1:0] slot_addr_q;
  logic part_valid_q;
  logic [PartBits-1:0] part_index_q;
  logic [SlotWordBits-1:0] part_word_q;
  logic [Parts-1:0][PartWidth-1:0] assembled_q;
  logic assembled_full_q;
  logic [RamAddrBits-1:0] assembled_addr_q;

  // context pass
  logic [COL_BITS-1:0] col_q;
  logic [ColWordBits-1:0] col_word_q;
  vn_t first_vn_q;
  logic prepared_all_q;
  logic group_valid_q;
  logic [RamAddrBits-1:0] group_low_addr_q;
  logic [RamAddrBits-1:0] group_high_addr_q;
  logic [COL_BITS-1:0] group_col_q;
  logic [ColWordBits-1:0] group_col_word_q;
  logic [LaneBits-1:0] group_turn_q;
  logic [LANES-1:0] group_keep_q;
  logic second_read_q;
  logic [COL_BITS-1:0] read_col_q;
  logic [ColWordBits-1:0] read_col_word_q;
  logic [LaneBits-1:0] read_turn_q;
  logic [LANES-1:0] read_keep_q;
  logic turn_valid_q;
  logic [COL_BITS-1:0] turn_col_q;
  logic [ColWordBits-1:0] turn_col_word_q;
  logic [LaneBits-1:0] turn_q;
  logic [LANES-1:0] keep_q;
  logic [Width-1:0] low_word_q;
  logic ctx_valid_q;
  kl_ctx_wr_t ctx_q;
  logic start_valid_q;

  logic [Width-1:0] ram_rdata;
  logic ram_en;
  logic ram_we;
  logic [RamAddrBits-1:0] ram_addr;
  logic [Width-1:0] ram_wdata;
  logic clearing;

  logic accept;
  logic abort_hit;
  /* verilator lint_off UNUSEDSIGNAL */  // the decoder fields of the code are not needed here
  kl_code_t code_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job_ready = state_q == IDLE;
  assign accept = job_valid && job_ready;
  assign abort_hit = abort.valid && abort.job == job_q.job && state_q != IDLE;

  // the code entry is taken into a register first, so the geometry arithmetic
  // starts from a flop and not from the code table's input port
  always_ff @(posedge clk) begin
    if (accept) begin
      code_q <= codes[job.code];
    end
  end

  vn_t info_end;
  vn_t buf_vns;

  assign info_end = (vn_t'(code_q.nb) - vn_t'(code_q.mb)) * vn_t'(code_q.z);
  assign buf_vns = vn_t'(code_q.nb) * vn_t'(code_q.z) - vn_t'(code_q.punct) - vn_t'(code_q.shorten);

  // combine
  logic read_last;
  logic combine_done;
  logic [2**PartBits-1:0][PartWidth-1:0] old_parts;
  logic [PartWidth-1:0] old_part;
  logic [PartWidth-1:0] new_part;
  logic read_old;
  logic [LANES-1:0] keep_old;

  assign read_last = stage_word_q == StageWordBits'(Parts * int'(slot_words_q) - 1);
  assign combine_done = state_q == COMBINE && !reading_q && !part_valid_q && !assembled_full_q;
  assign stage_rd_en = state_q == COMBINE && reading_q;
  assign stage_rd_word = stage_word_q;
  // the slot word is padded with zeros to a power of two of parts, so the part
  // index can never pass its end
  assign old_parts = (2 ** PartBits * PartWidth)'(ram_rdata);
  assign old_part = old_parts[part_index_q];

  // A NEW whose buffer ends inside a slot word reads that word as well and keeps
  // its lanes past the end. The staging buffer holds zeros there, and those
  // positions must keep what earlier jobs wrote.
  assign read_old = merge_q || (slot_word_q == last_word_q && tail_q != '0);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      keep_old[lane] = part_word_q == last_word_q && tail_q != '0
          && {part_index_q, LaneBits'(lane)} >= tail_llrs_q;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_add
    kl_llr_t old_llr;
    sum_t sum;

    assign old_llr = kl_llr_t'(old_part[lane*LLR_BITS+:LLR_BITS]);
    assign sum = sum_t'(old_llr) + sum_t'(stage_rd_llr[lane]);

    always_comb begin
      if (keep_old[lane]) begin
        new_part[lane*LLR_BITS+:LLR_BITS] = old_llr;
      end else if (!merge_q) begin
        new_part[lane*LLR_BITS+:LLR_BITS] = stage_rd_llr[lane];
      end else if (sum > sum_t'(LLR_MAX)) begin
        new_part[lane*LLR_BITS+:LLR_BITS] = kl_llr_t'(LLR_MAX);
      end else if (sum < -sum_t'(LLR_MAX)) begin
        new_part[lane*LLR_BITS+:LLR_BITS] = -kl_llr_t'(LLR_MAX);
      end else begin
        new_part[lane*LLR_BITS+:LLR_BITS] = kl_llr_t'(sum);
      end
    end
  end

  // context: VN v = first_vn + lane sits at buffer VN u = v - P, or v - P - S past K
  logic info_group;
  signed_vn_t first_u;
  signed_vn_t low_index;
  logic [SlotWordBits-1:0] low_word;
  logic [SlotWordBits-1:0] high_word;
  logic [LANES-1:0] keep;
  logic last_group;

  assign info_group = first_vn_q < info_end_q;
  assign first_u = signed_vn_t'(first_vn_q) - signed_vn_t'(punct_q)
      - (info_group ? signed_vn_t'(0) : signed_vn_t'(shorten_q));
  assign low_index = first_u >>> LaneBits;
  // Both words are clamped into the slot, because a group that lies wholly in the
  // punctured part still reads the RAM, although all of its lanes are masked.
  assign low_word = low_index < 0 ? '0 : SlotWordBits'(low_index);
  assign high_word = low_index + signed_vn_t'(1) >= signed_vn_t'(SlotWords)
      ? SlotWordBits'(SlotWords - 1) : low_index < 0 ? '0 : SlotWordBits'(low_index + signed_vn_t'(1));
  assign last_group = col_q == COL_BITS'(nb_q - 1'b1) && col_word_q == ColWordBits'(col_words_q - 1'b1);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      keep[lane] = !info_group
          || (first_vn_q + vn_t'(lane) >= punct_q && first_vn_q + vn_t'(lane) < short_end_q);
    end
  end

  // slot RAM port
  // Every address comes straight from a register, because it fans out to all the macros.
  logic prepare;

  assign prepare   = state_q == CONTEXT && !prepared_all_q && (!group_valid_q || second_read_q);

  // the clear walks the RAM with the combine address register
  assign clearing  = state_q == CLEAR;
  assign ram_wdata = clearing ? '0 : assembled_q;

  always_comb begin
    ram_en   = 1'b0;
    ram_we   = 1'b0;
    ram_addr = slot_addr_q;
    if (clearing) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
    end else if (state_q == COMBINE && assembled_full_q) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = assembled_addr_q;
    end else if (state_q == COMBINE && reading_q && part_q == '0 && read_old) begin
      ram_en = 1'b1;
    end else if (state_q == CONTEXT && group_valid_q) begin
      ram_en   = 1'b1;
      ram_addr = second_read_q ? group_high_addr_q : group_low_addr_q;
    end
  end

  kl_ram_sp #(
      .Cfg  (Cfg),
      .Words(RamWords),
      .Width(Width)
  ) u_slots (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // turned and masked context word
  logic [2*Width-1:0] pair;
  logic [Width-1:0] turned;
  kl_ctx_wr_t ctx_new;

  assign pair   = {ram_rdata, low_word_q};
  assign turned = pair[int'(turn_q)*VnWidth+:Width];

  always_comb begin
    ctx_new = '0;
    ctx_new.ctx = job_q.ctx;
    ctx_new.col = turn_col_q;
    ctx_new.word = turn_col_word_q;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int index = 0; index < GF_BITS; index++) begin
        ctx_new.llr[lane][index] = keep_q[lane]
            ? kl_llr_t'(turned[lane*VnWidth+index*LLR_BITS+:LLR_BITS]) : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (part_valid_q) begin
      assembled_q[part_index_q] <= new_part;
    end
    if (state_q == CONTEXT && group_valid_q && second_read_q) begin
      low_word_q <= ram_rdata;
    end
    if (turn_valid_q) begin
      ctx_q <= ctx_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CLEAR;
      job_q <= '0;
      status_q <= KL_ST_OK;
      aborted_q <= 1'b0;
      combined_q <= 1'b0;
      slot_valid_q <= '0;
      nb_q <= '0;
      col_words_q <= '0;
      punct_q <= '0;
      shorten_q <= '0;
      info_end_q <= '0;
      short_end_q <= '0;
      slot_words_q <= '0;
      last_word_q <= '0;
      tail_q <= '0;
      tail_llrs_q <= '0;
      merge_q <= 1'b0;
      base_q <= '0;
      reading_q <= 1'b0;
      stage_word_q <= '0;
      part_q <= '0;
      slot_word_q <= '0;
      slot_addr_q <= '0;
      part_valid_q <= 1'b0;
      part_index_q <= '0;
      part_word_q <= '0;
      assembled_full_q <= 1'b0;
      assembled_addr_q <= '0;
      col_q <= '0;
      col_word_q <= '0;
      first_vn_q <= '0;
      prepared_all_q <= 1'b0;
      group_valid_q <= 1'b0;
      group_low_addr_q <= '0;
      group_high_addr_q <= '0;
      group_col_q <= '0;
      group_col_word_q <= '0;
      group_turn_q <= '0;
      group_keep_q <= '0;
      second_read_q <= 1'b0;
      read_col_q <= '0;
      read_col_word_q <= '0;
      read_turn_q <= '0;
      read_keep_q <= '0;
      turn_valid_q <= 1'b0;
      turn_col_q <= '0;
      turn_col_word_q <= '0;
      turn_q <= '0;
      keep_q <= '0;
      ctx_valid_q <= 1'b0;
      start_valid_q <= 1'b0;
    end else begin
      if (abort_hit) begin
        aborted_q <= 1'b1;
      end
      if (slot_inv.valid) begin
        slot_valid_q[slot_inv.slot] <= 1'b0;
      end

      // staging data of the previous cycle
      part_valid_q <= stage_rd_en;
      part_index_q <= part_q;
      part_word_q  <= slot_word_q;
      if (part_valid_q && part_index_q == PartBits'(Parts - 1)) begin
        assembled_full_q <= 1'b1;
        assembled_addr_q <= base_q + RamAddrBits'(part_word_q);
      end else if (ram_we) begin
        assembled_full_q <= 1'b0;
      end

      // context pipeline
      turn_valid_q <= state_q == CONTEXT && group_valid_q && second_read_q;
      turn_col_q <= read_col_q;
      turn_col_word_q <= read_col_word_q;
      turn_q <= read_turn_q;
      keep_q <= read_keep_q;
      ctx_valid_q <= turn_valid_q;
      start_valid_q <= combine_done;

      case (state_q)
        CLEAR: begin
          slot_addr_q <= slot_addr_q + 1'b1;
          if (slot_addr_q == RamAddrBits'(RamWords - 1)) begin
            state_q <= IDLE;
          end
        end
        IDLE: begin
          if (accept) begin
            job_q <= job;
            status_q <= job_status;
            aborted_q <= 1'b0;
            combined_q <= 1'b0;
            if (job_status == KL_ST_OK) begin
              state_q <= SETUP;
            end else begin
              state_q <= RESPOND;
              if (!job.combine) begin
                slot_valid_q[job.slot] <= 1'b0;
              end
            end
          end
        end
        SETUP: begin
          state_q <= COMBINE;
          nb_q <= code_q.nb;
          col_words_q <= (ColWordBits + 1)'(code_q.z >> LaneBits);
          punct_q <= vn_t'(code_q.punct);
          shorten_q <= vn_t'(code_q.shorten);
          info_end_q <= info_end;
          short_end_q <= info_end - vn_t'(code_q.shorten);
          slot_words_q <= (SlotWordBits + 1)'((buf_vns + vn_t'(LANES - 1)) >> LaneBits);
          last_word_q <= SlotWordBits'((buf_vns - 1'b1) >> LaneBits);
          tail_q <= LaneBits'(buf_vns);
          tail_llrs_q <= (PartBits + LaneBits)'(GF_BITS) * (PartBits + LaneBits)'(LaneBits'(buf_vns));
          merge_q <= job_q.combine && slot_valid_q[job_q.slot];
          base_q <= RamAddrBits'(job_q.slot) * RamAddrBits'(SlotWords);
          slot_addr_q <= RamAddrBits'(job_q.slot) * RamAddrBits'(SlotWords);
          reading_q <= 1'b1;
          stage_word_q <= '0;
          part_q <= '0;
          slot_word_q <= '0;
        end
        COMBINE: begin
          if (reading_q) begin
            stage_word_q <= stage_word_q + 1'b1;
            if (part_q == PartBits'(Parts - 1)) begin
              part_q <= '0;
              slot_word_q <= slot_word_q + 1'b1;
              slot_addr_q <= slot_addr_q + 1'b1;
            end else begin
              part_q <= part_q + 1'b1;
            end
            if (read_last) begin
              reading_q <= 1'b0;
            end
          end
          if (combine_done) begin
            state_q <= CONTEXT;
            combined_q <= 1'b1;
            slot_valid_q[job_q.slot] <= 1'b1;
            col_q <= '0;
            col_word_q <= '0;
            first_vn_q <= '0;
            prepared_all_q <= 1'b0;
            group_valid_q <= 1'b0;
            second_read_q <= 1'b0;
          end
        end
        CONTEXT: begin
          // the next group's addresses are prepared while the current one is read
          if (prepare) begin
            group_valid_q <= 1'b1;
            group_low_addr_q <= base_q + RamAddrBits'(low_word);
            group_high_addr_q <= base_q + RamAddrBits'(high_word);
            group_col_q <= col_q;
            group_col_word_q <= col_word_q;
            group_turn_q <= LaneBits'(first_u);
            group_keep_q <= keep;
            first_vn_q <= first_vn_q + vn_t'(LANES);
            if (last_group) begin
              prepared_all_q <= 1'b1;
            end else if (col_word_q == ColWordBits'(col_words_q - 1'b1)) begin
              col_word_q <= '0;
              col_q <= col_q + 1'b1;
            end else begin
              col_word_q <= col_word_q + 1'b1;
            end
          end else if (second_read_q) begin
            group_valid_q <= 1'b0;
          end
          if (group_valid_q) begin
            second_read_q <= !second_read_q;
            if (!second_read_q) begin
              read_col_q <= group_col_q;
              read_col_word_q <= group_col_word_q;
              read_turn_q <= group_turn_q;
              read_keep_q <= group_keep_q;
            end
          end
          if (prepared_all_q && !group_valid_q && !turn_valid_q && !ctx_valid_q) begin
            state_q <= RESPOND;
          end
        end
        default: begin
          if (load_rsp_ready) begin
            state_q <= IDLE;
          end
        end
      endcase
    end
  end

  assign slot_valid = slot_valid_q;
  assign stage_busy = state_q == SETUP || state_q == COMBINE;
  assign ctx_wr = ctx_q;
  assign ctx_wr_valid = ctx_valid_q;

  // context start, four cycles ahead of the first write
  always_comb begin
    ctx_start = '0;
    ctx_start.valid = start_valid_q;
    ctx_start.ctx = job_q.ctx;
    ctx_start.costs = 1'b0;
  end

  always_comb begin
    load_rsp = '0;
    load_rsp.job = job_q.job;
    load_rsp.ctx = job_q.ctx;
    load_rsp.status = (status_q == KL_ST_OK && aborted_q) ? KL_ST_ABORTED : status_q;
    load_rsp.combined = combined_q;
    load_rsp.added = combined_q && merge_q;
  end

  assign load_rsp_valid = state_q == RESPOND;
  assign busy = state_q != IDLE;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n)
      load_rsp_valid && !load_rsp_ready |=> load_rsp_valid && $stable(
      load_rsp
  ))
  else $error("kl_ratematch_softbuf: response changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == COMBINE && assembled_full_q |-> !(reading_q && part_q == '0 && read_old))
  else $error("kl_ratematch_softbuf: slot read and write in the same cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      clearing |-> ram_we && ram_wdata == '0 && !job_ready)
  else $error("kl_ratematch_softbuf: slot clear without a zero write or with a job let in");

  assert property (@(posedge clk) disable iff (!rst_n)
      part_valid_q |-> {1'b0, part_index_q} < (PartBits + 1)'(Parts))
  else $error("kl_ratematch_softbuf: staging part %0d out of range", part_index_q);

  // INVALIDATE can clear the code's valid bit after the job has taken it, and the job still
  // runs on the old code, so only the buffer length is checked here.
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == SETUP |-> int'(code_q.buf_len) == GF_BITS * (int'(code_q.nb) * int'(code_q.z)
      - int'(code_q.punct) - int'(code_q.shorten)))
  else $error("kl_ratematch_softbuf: code %0d buffer length is off", job_q.code);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
