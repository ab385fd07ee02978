// Pass scheduler of the decoder. Each decoder slot walks its frame's layers in order, a
// layer being Z/16 row passes, and keeps one countdown per layer to the landing of its
// last message write in flight, timed by the output tables of the slot's check-node kind.
// A slot's next pass is ready once every edge slot will read its other one or two halves
// after the writes of their layers have landed, and once its first decision write falls
// after the previous iteration's syndrome pass. The two slots alternate at layer
// boundaries, and a pass issues on a 16-cycle boundary when the CNP takes its reservation.
module kl_layer_sched
  import kl_pkg::*;
  import kl_layer_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic         [    DEC_SLOTS-1:0]                  slot_load,
    input  logic         [    DEC_SLOTS-1:0]                  slot_loaded,
    input  kl_slot_cfg_t [    DEC_SLOTS-1:0]                  slot_cfg,
    output logic         [    DEC_SLOTS-1:0]                  slot_idle,
    output logic         [    DEC_SLOTS-1:0]                  slot_decoding,
    input  kl_abort_t                                         job_abort,
    output logic         [    DEC_SLOTS-1:0]                  end_valid,
    output kl_status_t   [    DEC_SLOTS-1:0]                  end_status,
    output logic         [    DEC_SLOTS-1:0][  ITER_BITS-1:0] end_iters,
    output logic         [    DEC_SLOTS-1:0][WEIGHT_BITS-1:0] end_weight,
    input  logic         [    DEC_SLOTS-1:0]                  end_taken,
    input  logic         [    DEC_SLOTS-1:0]                  slot_release,
    output logic         [    DEC_SLOTS-1:0][ ENTRY_BITS-1:0] eng_index,
    input  kl_link_t     [    DEC_SLOTS-1:0]                  eng_link,
    output logic                                              rsv_valid,
    output logic         [      RW_BITS-1:0]                  rsv_dc,
    output kl_cnp_kind_t                                      rsv_kind,
    input  logic                                              rsv_ready,
    output logic                                              issue,
    output kl_pass_t                                          issue_pass,
    input  logic         [PASS_TAG_BITS-1:0]                  lookup_tag,
    output kl_pass_t                                          lookup_pass,
    output logic         [         TAGS-1:0]                  live,
    output logic         [    DEC_SLOTS-1:0][     MAX_MB-1:0] processed,
    output logic         [    DEC_SLOTS-1:0]                  syn_start,
    output logic         [    DEC_SLOTS-1:0]                  syn_cancel,
    input  logic         [    DEC_SLOTS-1:0]                  syn_done,
    input  logic         [    DEC_SLOTS-1:0][WEIGHT_BITS-1:0] syn_weight,
    input  logic         [    DEC_SLOTS-1:0]                  syn_reading,
    input  logic                                              chk_fe_read,
    input  logic                                              chk_fe_read2,
    input  kl_dslot_t                                         chk_fe_slot,
    input  logic         [     ROW_BITS-1:0]                  chk_fe_layer,
    input  logic         [     ROW_BITS-1:0]                  chk_fe_layer2,
    input  logic                                              chk_be_read,
    input  logic                                              chk_be_read2,
    input  kl_dslot_t                                         chk_be_slot,
    input  logic         [     ROW_BITS-1:0]                  chk_be_layer,
    input  logic         [     ROW_BITS-1:0]                  chk_be_layer2,
    input  logic                                              chk_msg_write,
    input  kl_dslot_t                                         chk_msg_slot,
    input  logic         [     ROW_BITS-1:0]                  chk_msg_layer,
    input  logic                                              chk_dec_write,
    input  kl_dslot_t                                         chk_dec_slot,
    input  kl_lane_ctl_t                                      chk_cnp_ctl
);

  localparam int unsigned SynPipe = 10;
  localparam int unsigned DcSlots = 1 << RW_BITS;
  localparam int unsigned LayerSlots = 1 << ROW_BITS;

  typedef kl_cd_t out_by_kind_t[2*DcSlots];

  // The tables and per-layer arrays are read through copies padded to a power of two,
  // so that no index can pass their end. The output tables are indexed by {kind, dc}.
  function automatic out_by_kind_t pad_by_kind(kl_out_table_t ems, kl_out_table_t tems);
    out_by_kind_t padded;
    for (int unsigned dc = 0; dc < DcSlots; dc++) begin
      padded[dc] = '0;
      padded[DcSlots+dc] = '0;
      if (dc <= MAX_RW) begin
        padded[dc] = ems[dc];
        padded[DcSlots+dc] = tems[dc];
      end
    end
    return padded;
  endfunction

  localparam out_by_kind_t FirstOut = pad_by_kind(
      kl_first_out_table(KL_CNP_EMS), kl_first_out_table(KL_CNP_TEMS)
  );
  localparam out_by_kind_t LastOut = pad_by_kind(
      kl_last_out_table(KL_CNP_EMS), kl_last_out_table(KL_CNP_TEMS)
  );

  // latest output start of any row, before the tables cut it to CD_BITS
  function automatic int unsigned latest_out();
    int unsigned latest;
    latest = 0;
    for (int unsigned kind = 0; kind < 2; kind++) begin
      for (int unsigned dc = 0; dc <= MAX_RW; dc++) begin
        if (kl_kind_takes(kl_cnp_kind_t'(kind), dc)) begin
          for (int unsigned k = 0; k < dc; k++) begin
            if (kl_kind_out_start(kl_cnp_kind_t'(kind), dc, k) > latest)
              latest = kl_kind_out_start(kl_cnp_kind_t'(kind), dc, k);
          end
        end
      end
    end
    return latest;
  endfunction

  typedef enum logic [2:0] {
    SLOT_IDLE,
    SLOT_LOAD,
    SLOT_RUN,
    SLOT_END,
    SLOT_OUT
  } slot_state_e;

  typedef enum logic [1:0] {
    ENG_IDLE,
    ENG_WALK,
    ENG_DRAIN,
    ENG_DONE
  } eng_state_e;

  if (DEC_SLOTS != 2) begin : g_slots_check
    $error("kl_layer_sched: the interleave is written for two decoder slots");
  end

  // the syndrome countdown is the longest, with a table of 72 entries at Z = 64
  if (DEC_WRITE_AT + latest_out() + MAX_ENTRIES * WORDS_PER_COL + SynPipe >= (1 << CD_BITS))
  begin : g_countdown_check
    $error("kl_layer_sched: countdowns of %0d bits are too short", CD_BITS);
  end

  function automatic kl_cd_t count_down(kl_cd_t value);
    return value == '0 ? '0 : value - 1'b1;
  endfunction

  function automatic kl_cd_t later(kl_cd_t value, kl_cd_t target);
    kl_cd_t next;
    next = count_down(value);
    return next > target ? next : target;
  endfunction

  function automatic kl_cd_t excess(kl_cd_t value, kl_cd_t allowed);
    return value > allowed ? value - allowed : '0;
  endfunction

  slot_state_e [DEC_SLOTS-1:0] state_q;
  logic [DEC_SLOTS-1:0] abort_pending_q;
  logic [DEC_SLOTS-1:0][ITER_BITS-1:0] iter_q;
  logic [DEC_SLOTS-1:0][ROW_BITS-1:0] layer_q;
  logic [DEC_SLOTS-1:0][PASS_BITS-1:0] pass_q;
  logic [DEC_SLOTS-1:0][MAX_MB-1:0] processed_q;
  kl_cd_t [DEC_SLOTS-1:0][MAX_MB-1:0] land_q;
  kl_cd_t [DEC_SLOTS-1:0][LayerSlots-1:0] land_pad;
  logic [DEC_SLOTS-1:0][LayerSlots-1:0] processed_pad;
  logic [DEC_SLOTS-1:0][LayerSlots-1:0][RW_BITS-1:0] row_weight_pad;
  logic [DEC_SLOTS-1:0][LayerSlots-1:0][ENTRY_BITS-1:0] row_base_pad;
  kl_cd_t [DEC_SLOTS-1:0] decide_q;
  kl_cd_t [DEC_SLOTS-1:0] syn_start_q;
  kl_cd_t [DEC_SLOTS-1:0] syn_busy_q;
  logic [DEC_SLOTS-1:0][ITER_BITS-1:0] syn_iter_q;
  logic [DEC_SLOTS-1:0] finish;
  logic [DEC_SLOTS-1:0] halt;
  kl_status_t [DEC_SLOTS-1:0] finish_status;

  logic [DEC_SLOTS-1:0] cand_valid;
  logic [DEC_SLOTS-1:0] cand_last;
  logic [DEC_SLOTS-1:0][RW_BITS-1:0] cand_dc;
  kl_cnp_kind_t [DEC_SLOTS-1:0] cand_kind;
  kl_cd_t [DEC_SLOTS-1:0] cand_last_out_q;
  kl_cd_t [DEC_SLOTS-1:0] cand_first_write_q;
  logic [DEC_SLOTS-1:0][ENTRY_BITS-1:0] cand_base;
  logic [DEC_SLOTS-1:0] ready;

  eng_state_e [DEC_SLOTS-1:0] eng_state_q;
  logic [DEC_SLOTS-1:0][RW_BITS-1:0] eng_k_q;
  logic [DEC_SLOTS-1:0] eng_fetch_q;
  logic [DEC_SLOTS-1:0][RW_BITS-1:0] eng_fetch_k_q;
  logic [DEC_SLOTS-1:0][ROW_BITS-1:0] eng_other_q;
  logic [DEC_SLOTS-1:0][ROW_BITS-1:0] eng_other2_q;
  logic [DEC_SLOTS-1:0] eng_three_q;
  logic [DEC_SLOTS-1:0] eng_term_valid_q;
  kl_cd_t [DEC_SLOTS-1:0] eng_term_q;
  kl_cd_t [DEC_SLOTS-1:0] eng_wait_q;
  logic [DEC_SLOTS-1:0] eng_restart;

  logic [BEAT_BITS-1:0] phase_q;
  kl_cd_t port_q;
  logic [PASS_TAG_BITS-1:0] tag_q;
  kl_cd_t [TAGS-1:0] tag_busy_q;
  kl_pass_t [TAGS-1:0] table_q;
  logic [TAGS-1:0] live_q;
  kl_dslot_t last_slot_q;
  kl_dslot_t choice;
  kl_dslot_t preferred;
  kl_dslot_t chosen;
  kl_dslot_t chosen_q;
  logic offer_q;
  logic [RW_BITS-1:0] offer_dc_q;
  kl_cnp_kind_t offer_kind_q;
  logic [DEC_SLOTS-1:0] kill;
  kl_cd_t issue_last_out;

  // candidate pass of each slot
  for (genvar slot = 0; slot < DEC_SLOTS; slot++) begin : g_cand
    assign row_weight_pad[slot] = (LayerSlots * RW_BITS)'(slot_cfg[slot].row_weight);
    assign row_base_pad[slot] = (LayerSlots * ENTRY_BITS)'(slot_cfg[slot].row_base);
    assign land_pad[slot] = (LayerSlots * CD_BITS)'(land_q[slot]);
    assign processed_pad[slot] = LayerSlots'(processed_q[slot]);
    assign cand_valid[slot] = state_q[slot] == SLOT_RUN && !halt[slot] &&
        iter_q[slot] <= slot_cfg[slot].iter_limit;
    assign cand_last[slot] = {1'b0, layer_q[slot]} == slot_cfg[slot].mb - 1'b1 &&
        {1'b0, pass_q[slot]} == slot_cfg[slot].q - 1'b1;
    assign cand_dc[slot] = row_weight_pad[slot][layer_q[slot]];
    assign cand_kind[slot] = slot_cfg[slot].kind;

    // The last output time of the candidate is registered, because the path from the
    // slot's code through the table to the syndrome countdown misses the clock. It
    // settles a cycle after the layer or the code changes, long before the next issue.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) cand_last_out_q[slot] <= '0;
      else cand_last_out_q[slot] <= LastOut[{cand_kind[slot], cand_dc[slot]}];
    end

    // The first decision write of the candidate is registered the same way, for the
    // syndrome terms of the walk (g_engine).
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) cand_first_write_q[slot] <= '0;
      else
        cand_first_write_q[slot] <= CD_BITS'(DEC_WRITE_AT) + FirstOut[{cand_kind[slot], cand_dc[slot]}];
    end
    assign cand_base[slot] = row_base_pad[slot][layer_q[slot]];
    assign ready[slot] = cand_valid[slot] && eng_state_q[slot] == ENG_DONE && eng_wait_q[slot] == '0;
    assign eng_index[slot] = cand_base[slot] + ENTRY_BITS'(eng_k_q[slot]);
    assign eng_restart[slot] = slot_loaded[slot] || (issue && issue_pass.slot == DSLOT_BITS'(slot));
  end

  // slot choice
  // We move to the other slot at a layer boundary and stay within a layer.
  assign preferred = pass_q[last_slot_q] == '0 ? ~last_slot_q : last_slot_q;
  assign choice = ready[preferred] ? preferred : ~preferred;

  // We register the offer for the next 16-cycle boundary a cycle ahead to keep the
  // reservation path short.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q      <= 1'b0;
      chosen_q     <= '0;
      offer_dc_q   <= '0;
      offer_kind_q <= KL_CNP_EMS;
    end else begin
      offer_q <= phase_q == BEAT_BITS'(MSG_LEN - 1) && port_q <= CD_BITS'(1) &&
          tag_busy_q[tag_q] <= CD_BITS'(1) && |ready;
      chosen_q <= choice;
      offer_dc_q <= cand_dc[choice];
      offer_kind_q <= cand_kind[choice];
    end
  end

  // A pass can only start on a 16-cycle boundary, so we raise the reservation on such a
  // boundary when rsv_ready, which depends on rsv_dc and rsv_kind alone, shows that the CNP
  // can take the row. A refused row is offered again 16 cycles later.
  assign chosen = chosen_q;
  assign rsv_dc = offer_dc_q;
  assign rsv_kind = offer_kind_q;

  // We keep a fresh abort out of this gate, because the abort input arrives too late for
  // the issue path. A pass that issues in the abort's cycle starts dead, just like a pass
  // issued a cycle earlier and killed now. An abort in the cycle before the boundary has
  // already moved the slot out of SLOT_RUN, where no kill reaches a new pass, so the
  // registered state must gate the offer too.
  assign rsv_valid = offer_q && state_q[chosen] == SLOT_RUN && !halt[chosen] && rsv_ready;
  assign issue = rsv_valid;

  always_comb begin
    issue_pass.slot  = chosen;
    issue_pass.layer = layer_q[chosen];
    issue_pass.pass  = pass_q[chosen];
    issue_pass.dc    = offer_dc_q;
    issue_pass.kind  = offer_kind_q;
    issue_pass.base  = cand_base[chosen];
    issue_pass.tag   = tag_q;
  end

  // issue port, tags and pass table
  assign issue_last_out = LastOut[{issue_pass.kind, issue_pass.dc}];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q     <= '0;
      port_q      <= '0;
      tag_q       <= '0;
      tag_busy_q  <= '0;
      live_q      <= '0;
      last_slot_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
      port_q  <= count_down(port_q);
      for (int tag = 0; tag < TAGS; tag++) begin
        tag_busy_q[tag] <= count_down(tag_busy_q[tag]);
        if (kill[table_q[tag].slot]) live_q[tag] <= 1'b0;
      end
      if (issue) begin
        port_q            <= CD_BITS'({issue_pass.dc, BEAT_BITS'(0)}) - 1'b1;
        tag_q             <= tag_q + 1'b1;
        tag_busy_q[tag_q] <= CD_BITS'(DEC_WRITE_AT) + issue_last_out + 1'b1;
        live_q[tag_q]     <= !kill[issue_pass.slot];
        last_slot_q       <= issue_pass.slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) table_q[tag_q] <= issue_pass;
  end

  assign lookup_pass = table_q[lookup_tag];
  assign live = live_q;

  // frame ends
  for (genvar slot = 0; slot < DEC_SLOTS; slot++) begin : g_end
    logic aborted;
    logic converged;
    logic exhausted;

    assign aborted = job_abort.valid && job_abort.job == slot_cfg[slot].job;
    assign converged = syn_done[slot] && syn_weight[slot] == '0;
    assign exhausted = syn_done[slot] && syn_iter_q[slot] == slot_cfg[slot].iter_limit;

    assign halt[slot] = state_q[slot] == SLOT_RUN &&
        (converged || exhausted || abort_pending_q[slot]);

    assign finish[slot] = halt[slot] || (state_q[slot] == SLOT_RUN && aborted);

    always_comb begin
      finish_status[slot] = KL_ST_ABORTED;
      if (converged) begin
        finish_status[slot] = KL_ST_OK;
      end else if (exhausted) begin
        finish_status[slot] = KL_ST_DECODE_FAIL;
      end
    end

    assign kill[slot] = finish[slot];
    assign syn_cancel[slot] = finish[slot];
    assign syn_start[slot] = state_q[slot] == SLOT_RUN && syn_start_q[slot] == CD_BITS'(1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[slot]         <= SLOT_IDLE;
        abort_pending_q[slot] <= 1'b0;
        end_status[slot]      <= KL_ST_OK;
        end_iters[slot]       <= '0;
        end_weight[slot]      <= '0;
      end else begin
        case (state_q[slot])
          SLOT_IDLE: begin
            abort_pending_q[slot] <= 1'b0;
            if (slot_load[slot]) state_q[slot] <= SLOT_LOAD;
          end
          SLOT_LOAD: begin
            if (aborted) abort_pending_q[slot] <= 1'b1;
            if (slot_loaded[slot]) state_q[slot] <= SLOT_RUN;
          end
          SLOT_RUN: begin
            if (finish[slot]) begin
              state_q[slot]    <= SLOT_END;
              end_status[slot] <= finish_status[slot];
              end_iters[slot]  <= finish_status[slot] == KL_ST_ABORTED ? '0 : syn_iter_q[slot];
              end_weight[slot] <= finish_status[slot] == KL_ST_ABORTED ? '0 : syn_weight[slot];
            end
          end
          SLOT_END: begin
            if (end_taken[slot]) state_q[slot] <= SLOT_OUT;
          end
          default: begin
            if (slot_release[slot]) state_q[slot] <= SLOT_IDLE;
          end
        endcase
      end
    end

    assign slot_idle[slot] = state_q[slot] == SLOT_IDLE;
    assign slot_decoding[slot] = state_q[slot] == SLOT_LOAD || state_q[slot] == SLOT_RUN;
    assign end_valid[slot] = state_q[slot] == SLOT_END;
  end

  // frame progress, layer landing times and syndrome timing
  for (genvar slot = 0; slot < DEC_SLOTS; slot++) begin : g_progress
    logic   issued;
    kl_cd_t decide_next;

    assign issued = issue && issue_pass.slot == DSLOT_BITS'(slot);
    assign decide_next = later(decide_q[slot], CD_BITS'(DEC_WRITE_AT) + cand_last_out_q[slot]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        iter_q[slot]      <= '0;
        layer_q[slot]     <= '0;
        pass_q[slot]      <= '0;
        processed_q[slot] <= '0;
        land_q[slot]      <= '0;
        decide_q[slot]    <= '0;
        syn_start_q[slot] <= '0;
        syn_busy_q[slot]  <= '0;
        syn_iter_q[slot]  <= '0;
      end else if (slot_loaded[slot]) begin
        iter_q[slot]      <= ITER_BITS'(1);
        layer_q[slot]     <= '0;
        pass_q[slot]      <= '0;
        processed_q[slot] <= '0;
        land_q[slot]      <= '0;
        decide_q[slot]    <= '0;
        syn_start_q[slot] <= '0;
        syn_busy_q[slot]  <= '0;
        syn_iter_q[slot]  <= ITER_BITS'(1);
      end else begin
        for (int layer = 0; layer < MAX_MB; layer++) begin
          land_q[slot][layer] <= count_down(land_q[slot][layer]);
        end
        decide_q[slot]    <= count_down(decide_q[slot]);
        syn_start_q[slot] <= finish[slot] ? '0 : count_down(syn_start_q[slot]);
        syn_busy_q[slot]  <= finish[slot] ? '0 : count_down(syn_busy_q[slot]);
        if (syn_done[slot]) syn_iter_q[slot] <= syn_iter_q[slot] + 1'b1;

        if (issued) begin
          processed_q[slot][layer_q[slot]] <= 1'b1;
          land_q[slot][layer_q[slot]] <= later(
              land_pad[slot][layer_q[slot]], CD_BITS'(MSG_WRITE_AT) + cand_last_out_q[slot]
          );
          decide_q[slot] <= decide_next;
          if (cand_last[slot]) begin
            syn_start_q[slot] <= decide_next;
            syn_busy_q[slot]  <= decide_next + CD_BITS'(slot_cfg[slot].e16) + CD_BITS'(SynPipe);
          end

          // next pass
          if ({1'b0, pass_q[slot]} == slot_cfg[slot].q - 1'b1) begin
            pass_q[slot] <= '0;
            if ({1'b0, layer_q[slot]} == slot_cfg[slot].mb - 1'b1) begin
              layer_q[slot] <= '0;
              iter_q[slot]  <= iter_q[slot] + 1'b1;
            end else begin
              layer_q[slot] <= layer_q[slot] + 1'b1;
            end
          end else begin
            pass_q[slot] <= pass_q[slot] + 1'b1;
          end
        end
      end
    end
  end

  assign processed = processed_q;

  // readiness of each slot's candidate
  // The wait counts the cycles until every condition holds, and we find it by walking the
  // candidate's edges one per cycle. The walk restarts after every issue of its slot,
  // the only event that can lengthen the wait.
  for (genvar slot = 0; slot < DEC_SLOTS; slot++) begin : g_engine
    kl_cd_t syn_term;
    kl_cd_t start_term;
    kl_cd_t first_wait;
    kl_cd_t first_wait_q;
    kl_cd_t first_wait_late;
    kl_cd_t wait_held;
    kl_cd_t wait_next;
    kl_cd_t edge_term;
    kl_cd_t lo_term;
    kl_cd_t hi_term;
    kl_cd_t edge_read;

    assign syn_term = excess(syn_busy_q[slot], cand_first_write_q[slot]);
    assign start_term = cand_last[slot] ? excess(syn_start_q[slot], CD_BITS'(1)) : '0;
    assign first_wait = syn_term > start_term ? syn_term : start_term;
    // A weight-3 edge waits for the later of its two other layers
    assign edge_read = CD_BITS'(MSG_READ_AT) + CD_BITS'({eng_fetch_k_q[slot], BEAT_BITS'(0)});
    assign lo_term = processed_pad[slot][eng_other_q[slot]] ? excess(
        land_pad[slot][eng_other_q[slot]], edge_read
    ) : '0;
    assign hi_term = eng_three_q[slot] && processed_pad[slot][eng_other2_q[slot]] ? excess(
        land_pad[slot][eng_other2_q[slot]], edge_read
    ) : '0;
    assign edge_term = hi_term > lo_term ? hi_term : lo_term;

    // The syndrome terms are taken on the walk's second edge, once the candidate's first
    // write time is registered, and their wait is registered and applied on the third edge,
    // one cycle lower. Both cuts are there because the path from the layer through the
    // output table and the syndrome counters to the wait compare misses the clock. The
    // terms count down as the counters do, so the wait comes out as if taken on the first
    // edge. The walk takes at least three cycles, and the third edge is also the first
    // that brings an edge term, so the wait takes the larger of the two.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) first_wait_q <= '0;
      else first_wait_q <= first_wait;
    end

    assign first_wait_late = count_down(first_wait_q);

    always_comb begin
      wait_held = count_down(eng_wait_q[slot]);
      if (eng_term_valid_q[slot] && eng_term_q[slot] > wait_held) wait_held = eng_term_q[slot];
      wait_next = wait_held;
      if (eng_state_q[slot] == ENG_WALK && eng_k_q[slot] == RW_BITS'(2) && first_wait_late > wait_held) begin
        wait_next = first_wait_late;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        eng_state_q[slot]      <= ENG_IDLE;
        eng_k_q[slot]          <= '0;
        eng_fetch_q[slot]      <= 1'b0;
        eng_fetch_k_q[slot]    <= '0;
        eng_other_q[slot]      <= '0;
        eng_other2_q[slot]     <= '0;
        eng_three_q[slot]      <= 1'b0;
        eng_term_valid_q[slot] <= 1'b0;
        eng_term_q[slot]       <= '0;
        eng_wait_q[slot]       <= '0;
      end else if (eng_restart[slot]) begin
        eng_state_q[slot]      <= ENG_WALK;
        eng_k_q[slot]          <= '0;
        eng_fetch_q[slot]      <= 1'b0;
        eng_term_valid_q[slot] <= 1'b0;
        eng_wait_q[slot]       <= '0;
      end else begin
        // walk
        eng_fetch_q[slot]   <= eng_state_q[slot] == ENG_WALK;
        eng_fetch_k_q[slot] <= eng_k_q[slot];
        eng_other_q[slot]   <= eng_link[slot].other_lo;
        eng_other2_q[slot]  <= eng_link[slot].other_hi;
        eng_three_q[slot]   <= eng_link[slot].three;
        if (eng_state_q[slot] == ENG_WALK) begin
          eng_k_q[slot] <= eng_k_q[slot] + 1'b1;
          if (eng_k_q[slot] == cand_dc[slot] - 1'b1) eng_state_q[slot] <= ENG_DRAIN;
        end

        // terms
        eng_term_valid_q[slot] <= eng_fetch_q[slot];
        eng_term_q[slot]       <= edge_term;
        if (eng_state_q[slot] == ENG_DRAIN && !eng_fetch_q[slot] && !eng_term_valid_q[slot]) begin
          eng_state_q[slot] <= ENG_DONE;
        end

        // wait
        eng_wait_q[slot] <= wait_next;
      end
    end
  end

`ifndef SYNTHESIS
  // Weight-3 events for the cover points: a walk that finds a half-C write in flight for
  // one of its reads, and a walk of a weight-3 frame whose pass the syndrome guard holds.
  // Each is one registered bit over both slots, so a testbench can count its rising edges.
  // Bit s of cover_tems_beside_ems is high while slot s runs a T-EMS frame and the other
  // slot an EMS frame.
  /* verilator lint_off UNUSEDSIGNAL */  // read by the testbenches' cover counts
  logic cover_wait_half_c;
  logic cover_syn_guard;
  logic [DEC_SLOTS-1:0] cover_tems_beside_ems;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DEC_SLOTS-1:0] wait_half_c;
  logic [DEC_SLOTS-1:0] syn_guard;

  for (genvar slot = 0; slot < DEC_SLOTS; slot++) begin : g_cover
    kl_half_t half_q;
    logic three_seen_q;
    kl_cd_t syn_term_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        half_q       <= KL_HALF_A;
        three_seen_q <= 1'b0;
        syn_term_q   <= '0;
      end else begin
        half_q     <= eng_link[slot].half;
        syn_term_q <= g_engine[slot].syn_term;
        if (slot_loaded[slot]) three_seen_q <= 1'b0;
        else if (eng_fetch_q[slot] && eng_three_q[slot]) three_seen_q <= 1'b1;
      end
    end

    assign wait_half_c[slot] = eng_fetch_q[slot] && eng_three_q[slot] && half_q != KL_HALF_C &&
        g_engine[slot].hi_term != '0;
    assign syn_guard[slot] = three_seen_q && !eng_restart[slot] && eng_state_q[slot] == ENG_WALK &&
        eng_k_q[slot] == RW_BITS'(1) && syn_term_q != '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cover_wait_half_c <= 1'b0;
      cover_syn_guard   <= 1'b0;
    end else begin
      cover_wait_half_c <= |wait_half_c;
      cover_syn_guard   <= |syn_guard;
    end
  end

  for (genvar slot = 0; slot < DEC_SLOTS; slot++) begin : g_cover_kind
    localparam int unsigned Other = DEC_SLOTS - 1 - slot;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cover_tems_beside_ems[slot] <= 1'b0;
      end else begin
        cover_tems_beside_ems[slot] <= state_q[slot] == SLOT_RUN && cand_kind[slot] == KL_CNP_TEMS &&
            state_q[Other] == SLOT_RUN && cand_kind[Other] == KL_CNP_EMS;
      end
    end
  end

  int unsigned cycle_q;
  int unsigned issued_at_q[TAGS];
  int unsigned decisions_q[DEC_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decisions_q <= '{default: 0};
    end else begin
      for (int slot = 0; slot < DEC_SLOTS; slot++) begin
        if (slot_loaded[slot]) begin
          decisions_q[slot] <= 0;
        end else if (chk_dec_write && chk_dec_slot == DSLOT_BITS'(slot)) begin
          decisions_q[slot] <= decisions_q[slot] + 1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
      if (issue) issued_at_q[tag_q] <= cycle_q;
    end
  end

  // iteration of each layer's latest pass
  logic [ITER_BITS-1:0] row_iter_q[DEC_SLOTS][MAX_MB];

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < DEC_SLOTS; slot++) begin
      if (slot_loaded[slot]) begin
        for (int layer = 0; layer < MAX_MB; layer++) row_iter_q[slot][layer] <= '0;
      end else if (issue && issue_pass.slot == DSLOT_BITS'(slot)) begin
        row_iter_q[slot][issue_pass.layer] <= iter_q[slot];
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> tag_busy_q[tag_q] == '0)
  else $error("kl_layer_sched: pass tag %0d reused while in flight", tag_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> phase_q == '0 && port_q == '0 && cand_valid[chosen] && offer_dc_q == cand_dc[chosen] &&
      offer_kind_q == cand_kind[chosen])
  else $error("kl_layer_sched: pass issued off its boundary or without a candidate");

  assert property (@(posedge clk) disable iff (!rst_n)
      chk_fe_read |-> land_q[chk_fe_slot][chk_fe_layer] == '0)
  else
    $error(
        "kl_layer_sched: slot %0d read layer %0d with a write in flight", chk_fe_slot, chk_fe_layer
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      chk_fe_read2 |-> land_q[chk_fe_slot][chk_fe_layer2] == '0)
  else
    $error(
        "kl_layer_sched: slot %0d read layer %0d with a write in flight", chk_fe_slot, chk_fe_layer2
    );

  // A decision read comes long after the message read of its pass, and the next
  // iteration's pass of the layer it reads may have issued by then. That pass writes the
  // read VNs only after they were read, which kl_layer checks word by word, so here we
  // only exclude writes of the reader's own iteration.
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_be_read |-> land_q[chk_be_slot][chk_be_layer] == '0 ||
      row_iter_q[chk_be_slot][chk_be_layer] == row_iter_q[chk_be_slot][chk_msg_layer] + 1'b1)
  else
    $error(
        "kl_layer_sched: decision read of slot %0d layer %0d with a write in flight",
        chk_be_slot,
        chk_be_layer
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      chk_be_read2 |-> land_q[chk_be_slot][chk_be_layer2] == '0 ||
      row_iter_q[chk_be_slot][chk_be_layer2] == row_iter_q[chk_be_slot][chk_msg_layer] + 1'b1)
  else
    $error(
        "kl_layer_sched: decision read of slot %0d layer %0d with a write in flight",
        chk_be_slot,
        chk_be_layer2
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      chk_msg_write |-> land_q[chk_msg_slot][chk_msg_layer] != '0)
  else
    $error(
        "kl_layer_sched: write to slot %0d layer %0d landed after the scoreboard expected it",
        chk_msg_slot,
        chk_msg_layer
    );

  assert property (@(posedge clk) disable iff (!rst_n) chk_dec_write |-> decide_q[chk_dec_slot] != '0)
  else $error("kl_layer_sched: decision write of slot %0d later than expected", chk_dec_slot);

  assert property (@(posedge clk) disable iff (!rst_n) chk_dec_write |-> !syn_reading[chk_dec_slot])
  else
    $error(
        "kl_layer_sched: decision write to slot %0d while its syndrome pass reads", chk_dec_slot
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      chk_cnp_ctl.valid && chk_cnp_ctl.beat == '0 |->
      cycle_q == issued_at_q[chk_cnp_ctl.tag] + LEAD +
      kl_kind_out_start(
      table_q[chk_cnp_ctl.tag].kind, int'(chk_cnp_ctl.dc), int'(chk_cnp_ctl.edge_idx)
  ))
  else
    $error(
        "kl_layer_sched: CNP output of tag %0d edge %0d of weight %0d, kind %0d, at %0d cycles after its issue",
        chk_cnp_ctl.tag,
        chk_cnp_ctl.edge_idx,
        chk_cnp_ctl.dc,
        table_q[chk_cnp_ctl.tag].kind,
        cycle_q - issued_at_q[chk_cnp_ctl.tag]
    );

  for (genvar slot = 0; slot < DEC_SLOTS; slot++) begin : g_check
    // the padded entries are never read
    assert property (@(posedge clk) disable iff (!rst_n)
        state_q[slot] == SLOT_RUN |-> {1'b0, layer_q[slot]} < slot_cfg[slot].mb &&
        slot_cfg[slot].mb <= (ROW_BITS + 1)'(MAX_MB) && cand_dc[slot] <= RW_BITS'(MAX_RW))
    else $error("kl_layer_sched: layer %0d of slot %0d outside the code", layer_q[slot], slot);

    assert property (@(posedge clk) disable iff (!rst_n)
        state_q[slot] == SLOT_RUN |-> cand_dc[slot] <= RW_BITS'(
        cand_kind[slot] == KL_CNP_TEMS ? MAX_RW : EMS_MAX_RW))
    else
      $error(
          "kl_layer_sched: slot %0d runs a row of weight %0d on check node kind %0d",
          slot,
          cand_dc[slot],
          cand_kind[slot]
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        issue && issue_pass.slot == DSLOT_BITS'(slot) |->
        cand_last_out_q[slot] == LastOut[{cand_kind[slot], cand_dc[slot]}])
    else $error("kl_layer_sched: slot %0d issued before its last output time settled", slot);

    assert property (@(posedge clk) disable iff (!rst_n)
        state_q[slot] == SLOT_RUN && eng_state_q[slot] == ENG_WALK |-> cand_dc[slot] >= RW_BITS'(3))
    else $error("kl_layer_sched: slot %0d walks a row of weight %0d", slot, cand_dc[slot]);

    assert property (@(posedge clk) disable iff (!rst_n)
        eng_fetch_q[slot] |-> eng_other_q[slot] < ROW_BITS'(MAX_MB) &&
        eng_other2_q[slot] < ROW_BITS'(MAX_MB))
    else
      $error(
          "kl_layer_sched: slot %0d links to layers %0d and %0d",
          slot,
          eng_other_q[slot],
          eng_other2_q[slot]
      );

    assert property (@(posedge clk) disable iff (!rst_n) syn_done[slot] |-> syn_busy_q[slot] > CD_BITS'(1))
    else $error("kl_layer_sched: syndrome of slot %0d finished later than planned", slot);

    assert property (@(posedge clk) disable iff (!rst_n)
        syn_start[slot] |-> decisions_q[slot] + int'(chk_dec_write && chk_dec_slot == DSLOT_BITS'(slot)) ==
        int'(syn_iter_q[slot]) * int'(slot_cfg[slot].nb) * int'(slot_cfg[slot].q))
    else $error("kl_layer_sched: syndrome of slot %0d started before its decisions landed", slot);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
