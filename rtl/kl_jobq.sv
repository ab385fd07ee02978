// Job queue: the table of 8 jobs between descriptor fetch and completion. The fetch fills the
// table, the arbiter picks one ring step a cycle in strict ring priority and ring order, and the
// table applies it along with the unit responses. A decode job holds an LLR context and its HARQ
// slot through the load, and jobs on one slot are serialized in the order their descriptors
// were read. A symbol-cost job takes a context but never a slot, so it ignores SLOT throughout.
module kl_jobq
  import kl_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter type dma_req_t = kl_dma_req_t,
    parameter type dma_rdata_t = kl_dma_rdata_t,
    parameter type dma_wdata_t = kl_dma_wdata_t,
    parameter type dma_wrsp_t = kl_dma_wrsp_t,
    parameter type load_req_t = kl_load_req_t,
    parameter type load_rsp_t = kl_load_rsp_t,
    parameter type dec_req_t = kl_dec_req_t,
    parameter type dec_rsp_t = kl_dec_rsp_t,
    parameter type enc_req_t = kl_enc_req_t,
    parameter type enc_rsp_t = kl_enc_rsp_t,
    parameter type hist_event_t = kl_hist_event_t,
    localparam int unsigned IndexBits = 15
) (
    input logic clk,
    input logic rst_n,

    input  kl_addr_t [    RINGS-1:0]                ring_base,
    input  logic     [    RINGS-1:0][          3:0] ring_size,
    input  logic     [    RINGS-1:0][IndexBits-1:0] ring_head,
    input  logic     [    RINGS-1:0]                ring_enable,
    input  logic     [    RINGS-1:0]                ring_reset,
    output logic     [    RINGS-1:0][IndexBits-1:0] ring_tail,
    output logic     [    RINGS-1:0]                ring_disable,
    input  kl_addr_t                                cpl_base,
    input  logic     [          3:0]                cpl_size,
    input  logic     [IndexBits-1:0]                cpl_tail,
    input  logic                                    cpl_enable,
    input  logic                                    cpl_reset,
    output logic     [IndexBits-1:0]                cpl_head,
    input  logic     [ITER_BITS-1:0]                def_iter,
    input  kl_cost_t                                cnp_offset,
    input  logic     [    CODES-1:0]                code_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the offset and RV alignment fields are needed here
    input  kl_code_table_t                          codes,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [    CODES-1:0]                code_in_use,
    input  logic                                    abort_valid,
    input  logic     [ TAG_BITS-1:0]                abort_tag,
    input  logic                                    flush_valid,
    input  logic     [    RINGS-1:0]                flush_mask,
    input  logic                                    slot_inv_valid,
    input  logic     [SLOT_BITS-1:0]                slot_inv_slot,
    output logic                                    cpl_written,
    output logic                                    cpl_write_err,
    output logic                                    desc_err,
    output logic                                    idle,

    output dma_req_t   desc_rd_req,
    output logic       desc_rd_req_valid,
    input  logic       desc_rd_req_ready,
    input  dma_rdata_t desc_rd_data,
    input  logic       desc_rd_data_valid,
    output logic       desc_rd_data_ready,
    output dma_req_t   cpl_wr_req,
    output logic       cpl_wr_req_valid,
    input  logic       cpl_wr_req_ready,
    output dma_wdata_t cpl_wr_data,
    output logic       cpl_wr_data_valid,
    input  logic       cpl_wr_data_ready,
    input  dma_wrsp_t  cpl_wr_rsp,
    input  logic       cpl_wr_rsp_valid,
    output logic       cpl_wr_rsp_ready,
    input  logic       dma_busy,

    output load_req_t    load_req,
    output logic         load_req_valid,
    input  logic         load_req_ready,
    input  load_rsp_t    load_rsp,
    input  logic         load_rsp_valid,
    output logic         load_rsp_ready,
    output kl_slot_inv_t slot_inv,
    output kl_abort_t    load_abort,

    output dec_req_t     dec_req,
    output logic         dec_req_valid,
    input  logic         dec_req_ready,
    output kl_abort_t    dec_abort,
    input  kl_ctx_free_t ctx_free,
    input  dec_rsp_t     dec_rsp,
    input  logic         dec_rsp_valid,
    output logic         dec_rsp_ready,

    output enc_req_t enc_req,
    output logic     enc_req_valid,
    input  logic     enc_req_ready,
    input  enc_rsp_t enc_rsp,
    input  logic     enc_rsp_valid,
    output logic     enc_rsp_ready,

    output hist_event_t hist_event,
    output logic        hist_event_valid,
    input  logic        hist_event_ready
);

  localparam int unsigned RingRoom = 4;
  localparam int unsigned RoomBits = $clog2(JOBS + 1);
  typedef enum logic [3:0] {
    JOB_FREE,
    JOB_FETCH,
    JOB_QUEUED,
    JOB_LOAD,
    JOB_DEC_WAIT,
    JOB_DEC,
    JOB_ENC,
    JOB_DONE,
    JOB_WRITE
  } job_state_e;

  // job table
  job_state_e [JOBS-1:0] state_q;
  logic [JOBS-1:0][RING_BITS-1:0] ring_q;
  logic [JOBS-1:0][IndexBits-1:0] index_q;
  logic [JOBS-1:0][TAG_BITS-1:0] tag_q;
  logic [JOBS-1:0] encode_q;
  logic [JOBS-1:0] costs_q;
  logic [JOBS-1:0][CODE_BITS-1:0] code_q;
  logic [JOBS-1:0][1:0] rv_q;
  logic [JOBS-1:0][SLOT_BITS-1:0] slot_q;
  logic [JOBS-1:0] combine_q;
  logic [JOBS-1:0][ITER_BITS-1:0] iter_q;
  logic [JOBS-1:0][COST_BITS-1:0] offset_q;
  logic [JOBS-1:0][E_BITS-1:0] e_bits_q;
  kl_addr_t [JOBS-1:0] in_addr_q;
  kl_addr_t [JOBS-1:0] out_addr_q;
  logic [JOBS-1:0][CTX_BITS-1:0] ctx_q;
  kl_status_t [JOBS-1:0] status_q;
  logic [JOBS-1:0] combined_q;
  logic [JOBS-1:0] added_q;
  logic [JOBS-1:0][ITER_BITS-1:0] iters_q;
  logic [JOBS-1:0][WEIGHT_BITS-1:0] weight_q;
  logic [JOBS-1:0] uses_code_q;
  logic [JOBS-1:0] abort_q;
  logic [JOBS-1:0] abort_sent_q;
  logic [JOBS-1:0] abort_match_q;
  logic [JOBS-1:0] claim_q;
  logic [JOBS-1:0][JOBS-1:0] wait_q;

  // fetch
  logic alloc_valid;
  kl_job_t alloc_job;
  logic [RING_BITS-1:0] alloc_ring;
  logic arrive_valid;
  kl_job_t arrive_job;
  logic arrive_good;
  logic arrive_drop;
  kl_status_t arrive_status;
  logic [RING_BITS-1:0] arrive_ring;
  logic [IndexBits-1:0] arrive_index;
  kl_desc_t arrive_desc;
  logic [CODES-1:0][3:0] code_aligned;
  logic [JOBS-1:0] job_free;
  logic [RINGS-1:0] ring_has_room;
  logic [RINGS-1:0] ring_blocked;
  logic [RINGS-1:0][RoomBits-1:0] ring_pending;
  logic [RINGS-1:0][RoomBits-1:0] ring_pending_q;
  logic alloc_valid_q;
  logic [RING_BITS-1:0] alloc_ring_q;

  // dispatch
  logic action_load;
  logic action_encode;
  logic action_abort;
  logic action_invalidate;
  kl_job_t action_job;
  logic [SLOT_BITS-1:0] action_slot;
  logic [JOBS-1:0] job_loading;
  logic [JOBS-1:0] job_decoding;
  logic [HARQ_SLOTS-1:0] slot_held_q;
  logic [HARQ_SLOTS-1:0] inv_pending_q;
  logic [CONTEXTS-1:0] ctx_busy_q;
  logic [CONTEXTS-1:0] ctx_release;
  logic ctx_avail;
  logic [CTX_BITS-1:0] ctx_pick;
  logic [JOBS-1:0] release_now;

  // slot invalidates
  logic [HARQ_SLOTS-1:0] slot_taken;
  logic inv_from_load;
  logic inv_from_slot_load;
  logic inv_from_reg;
  logic [SLOT_BITS-1:0] inv_reg_slot;

  // load, decode and encode responses
  kl_job_t load_job;
  logic load_ok;
  kl_job_t dec_wait_abort_job;
  logic dec_wait_abort;
  kl_job_t dec_pick_job;
  logic dec_pick;
  logic [JOBS-1:0] dec_waiting;
  kl_job_t load_abort_job;
  logic load_abort_pick;
  kl_job_t dec_abort_job;
  logic dec_abort_pick;

  // completion
  logic take_valid;
  kl_job_t take_job;
  kl_cpl_t take_record;
  logic retire_valid;
  kl_job_t retire_job;
  logic retire_err;
  logic [JOBS-1:0] done_mask;
  logic [JOBS-1:0] job_counted;
  logic unused_fields;

  assign unused_fields = ^{
    load_rsp.ctx, arrive_desc.reserved0, arrive_desc.reserved1, arrive_desc.reserved3
  };

  // fetch
  always_comb begin
    for (int unsigned code = 0; code < CODES; code++) begin
      code_aligned[code] = codes[code].k0_aligned;
    end
  end

  always_comb begin
    ring_pending = '0;
    for (int unsigned job = 0; job < JOBS; job++) begin
      job_free[job] = state_q[job] == JOB_FREE;
      if (state_q[job] == JOB_FETCH || state_q[job] == JOB_QUEUED) begin
        ring_pending[ring_q[job]] = ring_pending[ring_q[job]] + 1'b1;
      end
    end
  end

  // ring room, a cycle late
  // The room comes from the pending counts of the previous cycle plus the job allocated
  // in it, so the count and the compare stay off the pick path. It never overstates the
  // room, and a job that leaves its ring frees the room one cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_pending_q <= '0;
      alloc_valid_q  <= 1'b0;
      alloc_ring_q   <= '0;
    end else begin
      ring_pending_q <= ring_pending;
      alloc_valid_q  <= alloc_valid;
      alloc_ring_q   <= alloc_ring;
    end
  end

  always_comb begin
    for (int unsigned ring = 0; ring < RINGS; ring++) begin
      ring_has_room[ring] = ring_pending_q[ring] +
          RoomBits'(alloc_valid_q && alloc_ring_q == RING_BITS'(ring)) < RoomBits'(RingRoom);
    end
  end

  kl_jobq_fetch #(
      .Cfg    (Cfg),
      .req_t  (dma_req_t),
      .rdata_t(dma_rdata_t)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .ring_base    (ring_base),
      .ring_size    (ring_size),
      .ring_head    (ring_head),
      .ring_enable  (ring_enable),
      .ring_reset   (ring_reset),
      .flush_valid  (flush_valid),
      .flush_mask   (flush_mask),
      .code_valid   (code_valid),
      .code_aligned (code_aligned),
      .ring_tail    (ring_tail),
      .ring_disable (ring_disable),
      .desc_err     (desc_err),
      .job_free     (job_free),
      .ring_has_room(ring_has_room),
      .ring_blocked (ring_blocked),
      .alloc_valid  (alloc_valid),
      .alloc_job    (alloc_job),
      .alloc_ring   (alloc_ring),
      .arrive_valid (arrive_valid),
      .arrive_job   (arrive_job),
      .arrive_good  (arrive_good),
      .arrive_drop  (arrive_drop),
      .arrive_status(arrive_status),
      .arrive_ring  (arrive_ring),
      .arrive_index (arrive_index),
      .arrive_desc  (arrive_desc),
      .rd_req       (desc_rd_req),
      .rd_req_valid (desc_rd_req_valid),
      .rd_req_ready (desc_rd_req_ready),
      .rd_data      (desc_rd_data),
      .rd_data_valid(desc_rd_data_valid),
      .rd_data_ready(desc_rd_data_ready)
  );

  // contexts
  assign ctx_avail = !(&ctx_busy_q);

  always_comb begin
    ctx_pick = '0;
    for (int ctx = CONTEXTS - 1; ctx >= 0; ctx--) begin
      if (!ctx_busy_q[ctx]) begin
        ctx_pick = CTX_BITS'(ctx);
      end
    end
  end

  always_comb begin
    ctx_release = '0;
    if (ctx_free.valid) begin
      ctx_release[ctx_free.ctx] = 1'b1;
    end
    if (load_rsp_valid && !load_ok) begin
      ctx_release[ctx_q[load_job]] = 1'b1;
    end
    if (dec_wait_abort) begin
      ctx_release[ctx_q[dec_wait_abort_job]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_busy_q <= '0;
    end else begin
      ctx_busy_q <= ctx_busy_q & ~ctx_release;
      if (action_load) begin
        ctx_busy_q[ctx_pick] <= 1'b1;
      end
    end
  end

  // load responses
  assign load_rsp_ready = 1'b1;
  assign load_job = load_rsp.job;
  assign load_ok = load_rsp.status == KL_ST_OK && !abort_q[load_job];

  // HARQ slots, held from the load dispatch to its response
  assign inv_from_load = load_rsp_valid && !combine_q[load_job] && !load_rsp.combined;
  assign inv_from_slot_load = inv_from_load && !costs_q[load_job];

  // The dispatch that takes a slot in this cycle holds it only from the next edge, so we keep
  // that slot out of the pick. Its invalidate then waits until the job releases the slot.
  always_comb begin
    slot_taken = '0;
    if (action_load && !costs_q[action_job]) begin
      slot_taken[action_slot] = 1'b1;
    end
  end

  always_comb begin
    inv_reg_slot = '0;
    inv_from_reg = 1'b0;
    for (int slot = HARQ_SLOTS - 1; slot >= 0; slot--) begin
      if (inv_pending_q[slot] && !slot_held_q[slot] && !slot_taken[slot]) begin
        inv_reg_slot = SLOT_BITS'(slot);
        inv_from_reg = 1'b1;
      end
    end
    inv_from_reg = inv_from_reg && !inv_from_slot_load;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_held_q <= '0;
      inv_pending_q <= '0;
      slot_inv <= '0;
    end else begin
      if (load_rsp_valid && !costs_q[load_job]) begin
        slot_held_q[slot_q[load_job]] <= 1'b0;
      end
      if (action_load && !costs_q[action_job]) begin
        slot_held_q[action_slot] <= 1'b1;
      end
      if (inv_from_reg) begin
        inv_pending_q[inv_reg_slot] <= 1'b0;
      end
      if (slot_inv_valid) begin
        inv_pending_q[slot_inv_slot] <= 1'b1;
      end
      // A NEW job aborted before its load clears the slot through the invalidate queue,
      // which goes out before any later load of the slot.
      if (action_invalidate) begin
        inv_pending_q[action_slot] <= 1'b1;
      end
      slot_inv.valid <= inv_from_slot_load || inv_from_reg;
      slot_inv.slot  <= inv_from_slot_load ? slot_q[load_job] : inv_reg_slot;
    end
  end

  // slot claims, released when the load ends or the job leaves without one
  always_comb begin
    release_now = '0;
    if (load_rsp_valid) begin
      release_now[load_job] = 1'b1;
    end
    if (action_abort) begin
      release_now[action_job] = 1'b1;
    end
  end

  // dispatch picks
  always_comb begin
    for (int unsigned job = 0; job < JOBS; job++) begin
      job_loading[job]  = state_q[job] == JOB_LOAD;
      dec_waiting[job]  = state_q[job] == JOB_DEC_WAIT;
      job_decoding[job] = state_q[job] == JOB_DEC;
    end
  end

  kl_jobq_arb #(
      .load_req_t(load_req_t),
      .dec_req_t (dec_req_t),
      .enc_req_t (enc_req_t)
  ) u_arb (
      .clk               (clk),
      .rst_n             (rst_n),
      .arrive_valid      (arrive_valid),
      .arrive_good       (arrive_good),
      .arrive_ring       (arrive_ring),
      .arrive_job        (arrive_job),
      .job_abort         (abort_q),
      .job_abort_sent    (abort_sent_q),
      .job_encode        (encode_q),
      .job_costs         (costs_q),
      .job_combine       (combine_q),
      .job_ring          (ring_q),
      .job_slot          (slot_q),
      .job_wait          (wait_q),
      .job_loading       (job_loading),
      .job_dec_waiting   (dec_waiting),
      .job_decoding      (job_decoding),
      .job_code          (code_q),
      .job_rv            (rv_q),
      .job_iter          (iter_q),
      .job_offset        (offset_q),
      .job_e_bits        (e_bits_q),
      .job_in_addr       (in_addr_q),
      .job_out_addr      (out_addr_q),
      .job_ctx           (ctx_q),
      .slot_held         (slot_held_q),
      .inv_pending       (inv_pending_q),
      .ctx_avail         (ctx_avail),
      .ctx_pick          (ctx_pick),
      .ring_blocked      (ring_blocked),
      .action_load       (action_load),
      .action_encode     (action_encode),
      .action_abort      (action_abort),
      .action_invalidate (action_invalidate),
      .action_job        (action_job),
      .action_slot       (action_slot),
      .dec_pick          (dec_pick),
      .dec_pick_job      (dec_pick_job),
      .dec_wait_abort    (dec_wait_abort),
      .dec_wait_abort_job(dec_wait_abort_job),
      .load_abort_pick   (load_abort_pick),
      .load_abort_job    (load_abort_job),
      .dec_abort_pick    (dec_abort_pick),
      .dec_abort_job     (dec_abort_job),
      .load_req          (load_req),
      .load_req_valid    (load_req_valid),
      .load_req_ready    (load_req_ready),
      .load_abort        (load_abort),
      .enc_req           (enc_req),
      .enc_req_valid     (enc_req_valid),
      .enc_req_ready     (enc_req_ready),
      .dec_req           (dec_req),
      .dec_req_valid     (dec_req_valid),
      .dec_req_ready     (dec_req_ready),
      .dec_abort         (dec_abort)
  );

  assign dec_rsp_ready = 1'b1;
  assign enc_rsp_ready = 1'b1;

  // abort by tag, matched one cycle after the register write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_match_q <= '0;
    end else begin
      for (int unsigned job = 0; job < JOBS; job++) begin
        abort_match_q[job] <= abort_valid && tag_q[job] == abort_tag &&
            (state_q[job] == JOB_QUEUED || (!encode_q[job] && (state_q[job] == JOB_LOAD ||
            state_q[job] == JOB_DEC_WAIT || state_q[job] == JOB_DEC)));
      end
    end
  end

  // job state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= {JOBS{JOB_FREE}};
      abort_q <= '0;
      abort_sent_q <= '0;
      claim_q <= '0;
      uses_code_q <= '0;
      wait_q <= '0;
    end else begin
      for (int unsigned job = 0; job < JOBS; job++) begin
        wait_q[job] <= wait_q[job] & ~release_now;
        if (abort_match_q[job]) begin
          abort_q[job] <= 1'b1;
        end
        if (release_now[job]) begin
          claim_q[job] <= 1'b0;
        end
      end

      if (alloc_valid) begin
        state_q[alloc_job] <= JOB_FETCH;
        abort_q[alloc_job] <= 1'b0;
        abort_sent_q[alloc_job] <= 1'b0;
        uses_code_q[alloc_job] <= 1'b0;
      end

      if (arrive_valid) begin
        if (arrive_drop) begin
          state_q[arrive_job] <= JOB_FREE;
        end else if (arrive_good) begin
          state_q[arrive_job] <= JOB_QUEUED;
          uses_code_q[arrive_job] <= 1'b1;
          if (arrive_desc.op == 2'(KL_OP_DECODE)) begin
            claim_q[arrive_job] <= 1'b1;
            for (int unsigned job = 0; job < JOBS; job++) begin
              wait_q[arrive_job][job] <= claim_q[job] && !release_now[job] &&
                  slot_q[job] == arrive_desc.slot;
            end
          end else begin
            wait_q[arrive_job] <= '0;
          end
        end else begin
          state_q[arrive_job] <= JOB_DONE;
        end
      end

      if (action_load) begin
        state_q[action_job] <= JOB_LOAD;
      end
      if (action_encode) begin
        state_q[action_job] <= JOB_ENC;
      end
      if (action_abort) begin
        state_q[action_job] <= JOB_DONE;
      end

      if (load_rsp_valid) begin
        state_q[load_job] <= load_ok ? JOB_DEC_WAIT : JOB_DONE;
      end
      if (dec_wait_abort) begin
        state_q[dec_wait_abort_job] <= JOB_DONE;
      end
      if (dec_pick) begin
        state_q[dec_pick_job] <= JOB_DEC;
      end
      if (load_abort_pick) begin
        abort_sent_q[load_abort_job] <= 1'b1;
      end
      if (dec_abort_pick) begin
        abort_sent_q[dec_abort_job] <= 1'b1;
      end
      if (dec_rsp_valid) begin
        state_q[dec_rsp.job] <= JOB_DONE;
      end
      if (enc_rsp_valid) begin
        state_q[enc_rsp.job] <= JOB_DONE;
      end
      if (take_valid) begin
        state_q[take_job] <= JOB_WRITE;
      end
      if (retire_valid) begin
        state_q[retire_job] <= JOB_FREE;
      end
    end
  end

  // job fields
  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      ring_q[alloc_job] <= alloc_ring;
    end

    if (arrive_valid) begin
      index_q[arrive_job] <= arrive_index;
      tag_q[arrive_job] <= arrive_desc.tag;
      encode_q[arrive_job] <= arrive_desc.op == 2'(KL_OP_ENCODE);
      costs_q[arrive_job] <= arrive_desc.op == 2'(KL_OP_COSTS);
      code_q[arrive_job] <= arrive_desc.code;
      rv_q[arrive_job] <= arrive_desc.rv;
      slot_q[arrive_job] <= arrive_desc.slot;
      combine_q[arrive_job] <= arrive_desc.combine;
      iter_q[arrive_job] <= arrive_desc.iter_limit == '0 ? def_iter :
          ITER_BITS'(arrive_desc.iter_limit);
      offset_q[arrive_job] <= codes[arrive_desc.code].offset_en ? codes[arrive_desc.code].offset :
          cnp_offset;
      e_bits_q[arrive_job] <= E_BITS'(arrive_desc.e_bits);
      in_addr_q[arrive_job] <= arrive_desc.in_addr;
      out_addr_q[arrive_job] <= arrive_desc.out_addr;
      status_q[arrive_job] <= arrive_status;
      combined_q[arrive_job] <= 1'b0;
      added_q[arrive_job] <= 1'b0;
      iters_q[arrive_job] <= '0;
      weight_q[arrive_job] <= '0;
    end

    if (action_load) begin
      ctx_q[action_job] <= ctx_pick;
    end
    if (action_abort) begin
      status_q[action_job] <= KL_ST_ABORTED;
    end
    if (load_rsp_valid) begin
      combined_q[load_job] <= load_rsp.combined && !costs_q[load_job];
      added_q[load_job] <= load_rsp.added && !costs_q[load_job];
      if (!load_ok) begin
        status_q[load_job] <= load_rsp.status == KL_ST_OK ? KL_ST_ABORTED : load_rsp.status;
      end
    end
    if (dec_wait_abort) begin
      status_q[dec_wait_abort_job] <= KL_ST_ABORTED;
    end
    if (dec_rsp_valid) begin
      status_q[dec_rsp.job] <= dec_rsp.status;
      if (dec_rsp.status != KL_ST_ABORTED) begin
        iters_q[dec_rsp.job]  <= dec_rsp.iters;
        weight_q[dec_rsp.job] <= dec_rsp.weight;
      end
    end
    if (enc_rsp_valid) begin
      status_q[enc_rsp.job] <= enc_rsp.status;
    end
  end

  // code use, for CODE_STATUS.BUSY after an INVALIDATE
  // A descriptor that passed its code check counts from its arrival, a cycle before its job
  // marks the code. Otherwise an INVALIDATE in the cycle of the check would leave the code
  // neither valid nor BUSY for that cycle.
  always_comb begin
    code_in_use = '0;
    for (int unsigned job = 0; job < JOBS; job++) begin
      if (state_q[job] != JOB_FREE && uses_code_q[job]) begin
        code_in_use[code_q[job]] = 1'b1;
      end
    end
    if (arrive_valid && arrive_good) begin
      code_in_use[arrive_desc.code] = 1'b1;
    end
  end

  // completion records
  always_comb begin
    for (int unsigned job = 0; job < JOBS; job++) begin
      done_mask[job] = state_q[job] == JOB_DONE;
    end
  end

  always_comb begin
    take_record = '0;
    take_record.tag = tag_q[take_job];
    take_record.ring = ring_q[take_job];
    take_record.combined = combined_q[take_job];
    take_record.status = 8'(status_q[take_job]);
    take_record.index = 16'(index_q[take_job]);
    take_record.iters = 5'(iters_q[take_job]);
    take_record.weight = 16'(weight_q[take_job]);
  end

  kl_jobq_cpl #(
      .Cfg    (Cfg),
      .req_t  (dma_req_t),
      .wdata_t(dma_wdata_t),
      .wrsp_t (dma_wrsp_t)
  ) u_cpl (
      .clk          (clk),
      .rst_n        (rst_n),
      .cpl_base     (cpl_base),
      .cpl_size     (cpl_size),
      .cpl_tail     (cpl_tail),
      .cpl_enable   (cpl_enable),
      .cpl_reset    (cpl_reset),
      .cpl_head     (cpl_head),
      .job_done     (done_mask),
      .event_ready  (hist_event_ready),
      .take_valid   (take_valid),
      .take_job     (take_job),
      .take_record  (take_record),
      .retire_valid (retire_valid),
      .retire_job   (retire_job),
      .retire_err   (retire_err),
      .wr_req       (cpl_wr_req),
      .wr_req_valid (cpl_wr_req_valid),
      .wr_req_ready (cpl_wr_req_ready),
      .wr_data      (cpl_wr_data),
      .wr_data_valid(cpl_wr_data_valid),
      .wr_data_ready(cpl_wr_data_ready),
      .wr_rsp       (cpl_wr_rsp),
      .wr_rsp_valid (cpl_wr_rsp_valid),
      .wr_rsp_ready (cpl_wr_rsp_ready)
  );

  // histogram event, in the cycle the record is taken
  always_comb begin
    for (int unsigned job = 0; job < JOBS; job++) begin
      job_counted[job] = !encode_q[job] &&
          (status_q[job] == KL_ST_OK || status_q[job] == KL_ST_DECODE_FAIL);
    end
  end

  assign hist_event_valid = take_valid && job_counted[take_job];

  always_comb begin
    hist_event = '0;
    hist_event.code = code_q[take_job];
    hist_event.fail = status_q[take_job] == KL_ST_DECODE_FAIL;
    hist_event.iters = iters_q[take_job];
    hist_event.added = added_q[take_job];
  end

  assign cpl_written   = retire_valid;
  assign cpl_write_err = retire_valid && retire_err;

  // idle once the table is empty and the AXI manager has nothing out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle <= 1'b1;
    end else begin
      idle <= job_free == '1 && !dma_busy && !alloc_valid;
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n) load_req_valid && !load_req_ready |=>
      load_req_valid && $stable(
      load_req
  ))
  else $error("kl_jobq: load request dropped before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) enc_req_valid && !enc_req_ready |=>
      enc_req_valid && $stable(
      enc_req
  ))
  else $error("kl_jobq: encode request dropped before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) dec_req_valid && !dec_req_ready |=>
      dec_req_valid && $stable(
      dec_req
  ))
  else $error("kl_jobq: decode request dropped before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      load_rsp_valid |-> state_q[load_job] == JOB_LOAD)
  else $error("kl_jobq: load response for job %0d that is not loading", load_job);

  assert property (@(posedge clk) disable iff (!rst_n)
      dec_rsp_valid |-> state_q[dec_rsp.job] == JOB_DEC)
  else $error("kl_jobq: decode response for job %0d that is not decoding", dec_rsp.job);

  assert property (@(posedge clk) disable iff (!rst_n)
      enc_rsp_valid |-> state_q[enc_rsp.job] == JOB_ENC)
  else $error("kl_jobq: encode response for job %0d that is not encoding", enc_rsp.job);

  assert property (@(posedge clk) disable iff (!rst_n)
      arrive_valid |-> state_q[arrive_job] == JOB_FETCH)
  else $error("kl_jobq: descriptor for job %0d that is not fetching", arrive_job);

  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> state_q[retire_job] == JOB_WRITE)
  else $error("kl_jobq: record retired for job %0d that is not writing", retire_job);

  assert property (@(posedge clk) disable iff (!rst_n) ctx_free.valid |-> ctx_busy_q[ctx_free.ctx])
  else $error("kl_jobq: context %0d freed while not in use", ctx_free.ctx);

  assert property (@(posedge clk) disable iff (!rst_n) action_load && !costs_q[action_job] |->
      !slot_held_q[slot_q[action_job]] && action_slot == slot_q[action_job])
  else $error("kl_jobq: HARQ slot dispatched twice");

  assert property (@(posedge clk) disable iff (!rst_n)
      action_invalidate |-> !costs_q[action_job] && !combine_q[action_job])
  else $error("kl_jobq: slot invalidated for a job that never owned it");

  assert property (@(posedge clk) disable iff (!rst_n)
      take_valid && costs_q[take_job] |-> !take_record.combined && !hist_event.added)
  else $error("kl_jobq: symbol-cost job %0d recorded as combined", take_job);

  assert property (@(posedge clk) disable iff (!rst_n)
      slot_inv.valid |-> !slot_held_q[slot_inv.slot])
  else $error("kl_jobq: slot invalidated while a job holds it");

  assert property (@(posedge clk) disable iff (!rst_n)
      action_load || action_encode || action_abort |-> state_q[action_job] == JOB_QUEUED)
  else $error("kl_jobq: dispatched a job that is not queued");

  // one record per job: a job is free again only after its record was written
  for (genvar job = 0; job < JOBS; job++) begin : g_job_check
    assert property (@(posedge clk) disable iff (!rst_n) state_q[job] == JOB_FREE && $past(
        state_q[job]
    ) != JOB_FREE |-> $past(
        state_q[job]
    ) == JOB_WRITE || $past(
        state_q[job]
    ) == JOB_FETCH)
    else $error("kl_jobq: job %0d left without a completion record", job);
  end

  // histogram events
  assert property (@(posedge clk) disable iff (!rst_n) hist_event_valid |-> hist_event_ready)
  else $error("kl_jobq: histogram event offered while the histogram unit cannot take it");

  assert property (@(posedge clk) disable iff (!rst_n) hist_event_valid |-> take_valid &&
      state_q[take_job] == JOB_DONE && !encode_q[take_job] &&
      (take_record.status == 8'(KL_ST_OK) || take_record.status == 8'(KL_ST_DECODE_FAIL)))
  else $error("kl_jobq: histogram event without a decode record to count");

  assert property (@(posedge clk) disable iff (!rst_n) take_valid && !encode_q[take_job] &&
      (take_record.status == 8'(KL_ST_OK) || take_record.status == 8'(KL_ST_DECODE_FAIL)) |->
      hist_event_valid && hist_event.code == code_q[take_job] &&
      hist_event.iters == take_record.iters &&
      hist_event.fail == (take_record.status == 8'(KL_ST_DECODE_FAIL)))
  else $error("kl_jobq: decode record of job %0d started without its histogram event", take_job);

  assert property (@(posedge clk) disable iff (!rst_n) take_valid && (encode_q[take_job] ||
      (take_record.status != 8'(KL_ST_OK) && take_record.status != 8'(KL_ST_DECODE_FAIL))) |->
      !hist_event_valid)
  else $error("kl_jobq: histogram event for a record that is not counted, job %0d", take_job);

  // the late room never lets a ring fetch past its share
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_room_check
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_has_room[ring] |-> ring_pending[ring] < RoomBits'(RingRoom))
    else $error("kl_jobq: ring %0d fetches with no room left", ring);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
