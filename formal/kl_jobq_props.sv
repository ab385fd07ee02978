// Checks on the job table, bound into every kl_jobq
module kl_jobq_props
  import kl_pkg::*;
#(
    localparam int unsigned IndexBits = 15
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic         [JOBS-1:0][      3:0]  state_q,
    input logic         [JOBS-1:0][RING_BITS-1:0] ring_q,
    input logic         [JOBS-1:0][SLOT_BITS-1:0] job_slot_q,
    input logic         [HARQ_SLOTS-1:0]       slot_held_q,
    input kl_cost_t                            cnp_offset,
    input kl_code_table_t                      codes,
    input logic                                alloc_valid,
    input kl_job_t                             alloc_job,
    input logic                                arrive_valid,
    input kl_job_t                             arrive_job,
    input logic                                arrive_good,
    input logic                                arrive_drop,
    input kl_status_t                          arrive_status,
    input logic         [RING_BITS-1:0]        arrive_ring,
    input logic         [IndexBits-1:0]        arrive_index,
    input kl_desc_t                            arrive_desc,
    input kl_load_req_t                        load_req,
    input logic                                load_req_valid,
    input logic                                load_req_ready,
    input kl_load_rsp_t                        load_rsp,
    input logic                                load_rsp_valid,
    input kl_dec_req_t                         dec_req,
    input logic                                dec_req_valid,
    input logic                                dec_req_ready,
    input kl_dec_rsp_t                         dec_rsp,
    input logic                                dec_rsp_valid,
    input kl_enc_req_t                         enc_req,
    input logic                                enc_req_valid,
    input logic                                enc_req_ready,
    input kl_enc_rsp_t                         enc_rsp,
    input logic                                enc_rsp_valid,
    input kl_ctx_free_t                        ctx_free,
    input kl_dma_req_t                         cpl_wr_req,
    input logic                                cpl_wr_req_valid,
    input logic                                cpl_wr_req_ready,
    input kl_dma_wdata_t                       cpl_wr_data,
    input logic                                cpl_wr_data_valid,
    input logic                                cpl_wr_data_ready,
    input logic                                cpl_wr_rsp_valid,
    input logic                                cpl_wr_rsp_ready
);

  // job states of kl_jobq
  localparam logic [3:0] Free = 4'd0;
  localparam logic [3:0] Fetch = 4'd1;
  localparam logic [3:0] Queued = 4'd2;
  localparam logic [3:0] Load = 4'd3;
  localparam logic [3:0] Decode = 4'd5;
  localparam logic [3:0] Encode = 4'd6;
  localparam logic [3:0] Done = 4'd7;
  localparam int unsigned WriteBits = 4;

  // events
  logic load_fire;
  logic dec_fire;
  logic enc_fire;
  logic cpl_req_fire;
  logic cpl_data_fire;
  logic cpl_rsp_fire;

  assign load_fire = load_req_valid && load_req_ready;
  assign dec_fire = dec_req_valid && dec_req_ready;
  assign enc_fire = enc_req_valid && enc_req_ready;
  assign cpl_req_fire = cpl_wr_req_valid && cpl_wr_req_ready;
  assign cpl_data_fire = cpl_wr_data_valid && cpl_wr_data_ready;
  assign cpl_rsp_fire = cpl_wr_rsp_valid && cpl_wr_rsp_ready;

  // per job, from its descriptor's arrival
  logic [JOBS-1:0] alive_q;
  logic [JOBS-1:0] owes_record_q;
  logic [JOBS-1:0] decode_q;
  logic [JOBS-1:0] costs_q;
  logic [JOBS-1:0][SLOT_BITS-1:0] slot_q;
  logic [JOBS-1:0] released_q;
  logic [JOBS-1:0][JOBS-1:0] older_q;
  logic [JOBS-1:0][TAG_BITS-1:0] tag_q;
  logic [JOBS-1:0][RING_BITS-1:0] ring_at_arrival_q;
  logic [JOBS-1:0][IndexBits-1:0] index_q;
  logic [JOBS-1:0][COST_BITS-1:0] offset_q;
  logic [JOBS-1:0] in_load_q;
  logic [JOBS-1:0] in_dec_q;
  logic [JOBS-1:0] in_enc_q;
  logic [CONTEXTS-1:0] ctx_in_dec_q;
  logic [WriteBits-1:0] cpl_data_done_q;
  logic [WriteBits-1:0] cpl_answered_q;
  kl_job_t cpl_data_job_q;

  // a job that goes from the queue straight to done gives up its place on the slot
  logic [JOBS-1:0][3:0] state_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_last_q <= '0;
    end else begin
      state_last_q <= state_q;
    end
  end

  logic [JOBS-1:0] left_queue;
  for (genvar job = 0; job < JOBS; job++) begin : g_left
    assign left_queue[job] = state_last_q[job] == Queued && state_q[job] == Done;
  end

  // ownership checks at each request
  logic load_slot_free;
  logic load_in_order;
  logic record_ok;
  logic record_data_ok;
  logic alloc_ok;
  logic offset_ok;
  logic load_costs_ok;
  logic record_costs_ok;
  kl_cpl_t record;

  assign record = kl_cpl_t'(cpl_wr_data.data);

  // exactly one record per descriptor, and one loading job per slot, symbol-cost jobs holding none
  logic arrive_owed;
  logic [JOBS-1:0] record_kept;
  logic slot_shared;

  assign arrive_owed = arrive_valid && !arrive_drop && owes_record_q[arrive_job];

  always_comb begin
    slot_shared = 1'b0;
    for (int job = 0; job < JOBS; job++) begin
      record_kept[job] = !owes_record_q[job] || (state_q[job] != Free && state_q[job] != Fetch);
      for (int other = job + 1; other < JOBS; other++) begin
        if (state_q[job] == Load && state_q[other] == Load && !costs_q[job] && !costs_q[other]
            && job_slot_q[job] == job_slot_q[other]) begin
          slot_shared = 1'b1;
        end
      end
    end
  end

  always_comb begin
    load_slot_free = 1'b1;
    load_in_order = 1'b1;
    for (int job = 0; job < JOBS; job++) begin
      if (in_load_q[job] && !costs_q[job] && slot_q[job] == load_req.slot) begin
        load_slot_free = 1'b0;
      end
      if (older_q[load_req.job][job] && decode_q[job] && !released_q[job] && slot_q[job] == load_req.slot) begin
        load_in_order = 1'b0;
      end
    end
  end

  // Slot ownership in the job table's own terms. A loading job holds its slot, a load
  // request waits for the job it names, and no two loads share a slot.
  logic [JOBS-1:0] hold_ok;
  logic pending_ok;

  for (genvar job = 0; job < JOBS; job++) begin : g_hold
    logic shared;
    always_comb begin
      shared = 1'b0;
      for (int other = 0; other < JOBS; other++) begin
        if (other != job && in_load_q[other] && !costs_q[other] && slot_q[other] == slot_q[job]) shared = 1'b1;
      end
    end
    assign hold_ok[job] = (!in_dec_q[job] || state_q[job] == Decode) && (!in_enc_q[job] || state_q[job] == Encode)
        && (state_q[job] != Load || costs_q[job] || slot_held_q[job_slot_q[job]])
        && (!in_load_q[job] || (state_q[job] == Load && (costs_q[job] || (job_slot_q[job] == slot_q[job] && !shared))))
        && (state_q[job] != Load || in_load_q[job] || (load_req_valid && load_req.job == JOB_BITS'(job)));
  end

  assign pending_ok = state_q[load_req.job] == Load && !in_load_q[load_req.job] && (costs_q[load_req.job]
      || (load_req.slot == job_slot_q[load_req.job] && load_req.slot == slot_q[load_req.job] && load_slot_free));
  assign load_costs_ok = load_req.costs == costs_q[load_req.job];
  assign record_costs_ok = !costs_q[cpl_data_job_q] || !record.combined;

  assign record_ok = owes_record_q[cpl_wr_req.job];
  assign record_data_ok = record.tag == tag_q[cpl_data_job_q] && record.ring == ring_at_arrival_q[cpl_data_job_q]
      && record.index == 16'(index_q[cpl_data_job_q]);
  assign alloc_ok = !alive_q[alloc_job];
  assign offset_ok = dec_req.offset == offset_q[dec_req.job];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= '0;
      owes_record_q <= '0;
      decode_q <= '0;
      costs_q <= '0;
      slot_q <= '0;
      released_q <= '0;
      older_q <= '0;
      tag_q <= '0;
      ring_at_arrival_q <= '0;
      index_q <= '0;
      offset_q <= '0;
      in_load_q <= '0;
      in_dec_q <= '0;
      in_enc_q <= '0;
      ctx_in_dec_q <= '0;
      cpl_data_done_q <= '0;
      cpl_answered_q <= '0;
      cpl_data_job_q <= '0;
    end else begin
      // a job lives from its allocation to its record, or to a dropped descriptor
      if (arrive_valid && arrive_drop) begin
        alive_q[arrive_job] <= 1'b0;
      end
      if (arrive_valid && !arrive_drop) begin
        owes_record_q[arrive_job] <= 1'b1;
        decode_q[arrive_job] <= arrive_good && arrive_desc.op == 2'(KL_OP_DECODE);
        costs_q[arrive_job] <= arrive_good && arrive_desc.op == 2'(KL_OP_COSTS);
        slot_q[arrive_job] <= arrive_desc.slot;
        released_q[arrive_job] <= !(arrive_good && arrive_desc.op == 2'(KL_OP_DECODE));
        tag_q[arrive_job] <= arrive_desc.tag;
        ring_at_arrival_q[arrive_job] <= arrive_ring;
        index_q[arrive_job] <= arrive_index;
        offset_q[arrive_job] <= codes[arrive_desc.code].offset_en ? codes[arrive_desc.code].offset :
            cnp_offset;
        for (int job = 0; job < JOBS; job++) begin
          older_q[arrive_job][job] <= owes_record_q[job] && job != int'(arrive_job);
        end
      end
      if (cpl_req_fire) begin
        owes_record_q[cpl_wr_req.job] <= 1'b0;
        alive_q[cpl_wr_req.job] <= 1'b0;
        cpl_data_job_q <= cpl_wr_req.job;
        for (int job = 0; job < JOBS; job++) begin
          older_q[job][cpl_wr_req.job] <= 1'b0;
        end
      end
      if (alloc_valid) begin
        alive_q[alloc_job] <= 1'b1;
      end

      // slot places end with the load or with leaving the queue without one
      for (int job = 0; job < JOBS; job++) begin
        if (left_queue[job]) begin
          released_q[job] <= 1'b1;
        end
      end
      if (load_fire) begin
        in_load_q[load_req.job] <= 1'b1;
      end
      if (load_rsp_valid) begin
        in_load_q[load_rsp.job] <= 1'b0;
        released_q[load_rsp.job] <= 1'b1;
      end

      // units
      if (dec_fire) begin
        in_dec_q[dec_req.job] <= 1'b1;
        ctx_in_dec_q[dec_req.ctx] <= 1'b1;
      end
      if (dec_rsp_valid) begin
        in_dec_q[dec_rsp.job] <= 1'b0;
      end
      if (ctx_free.valid) begin
        ctx_in_dec_q[ctx_free.ctx] <= 1'b0;
      end
      if (enc_fire) begin
        in_enc_q[enc_req.job] <= 1'b1;
      end
      if (enc_rsp_valid) begin
        in_enc_q[enc_rsp.job] <= 1'b0;
      end
      cpl_data_done_q <= cpl_data_done_q + WriteBits'(cpl_data_fire);
      cpl_answered_q <= cpl_answered_q + WriteBits'(cpl_rsp_fire);
    end
  end

`ifdef FORMAL
  // the descriptor fetch allocates free jobs and answers for jobs it fetches
  env_alloc: assume property (@(posedge clk) disable iff (!rst_n)
      !alloc_valid || state_q[alloc_job] == Free);
  env_arrive: assume property (@(posedge clk) disable iff (!rst_n)
      !arrive_valid || (state_q[arrive_job] == Fetch && arrive_ring == ring_q[arrive_job]
      && !(arrive_good && arrive_drop)
      && (arrive_good ? arrive_status == KL_ST_OK && arrive_desc.op <= 2'd2 && arrive_desc.iter_limit <= 5'd30
          && !(arrive_desc.op == 2'(KL_OP_COSTS) && arrive_desc.combine)
          : arrive_drop || arrive_status != KL_ST_OK)));
  env_fetch_once: assume property (@(posedge clk) disable iff (!rst_n) !(alloc_valid && arrive_valid
      && alloc_job == arrive_job));

  // the units answer only jobs they hold, and the decoder frees only contexts it holds
  env_load: assume property (@(posedge clk) disable iff (!rst_n)
      !load_rsp_valid || (in_load_q[load_rsp.job] && load_rsp.status != KL_ST_DECODE_FAIL));
  env_dec: assume property (@(posedge clk) disable iff (!rst_n) !dec_rsp_valid || in_dec_q[dec_rsp.job]);
  env_enc: assume property (@(posedge clk) disable iff (!rst_n) !enc_rsp_valid || in_enc_q[enc_rsp.job]);
  env_ctx: assume property (@(posedge clk) disable iff (!rst_n) !ctx_free.valid || ctx_in_dec_q[ctx_free.ctx]);
  env_cpl: assume property (@(posedge clk) disable iff (!rst_n)
      !cpl_wr_rsp_valid || cpl_answered_q != cpl_data_done_q);

  jq_slot_owner: assert property (@(posedge clk) disable iff (!rst_n) !load_fire || costs_q[load_req.job] || load_slot_free);
  jq_slot_hold: assert property (@(posedge clk) disable iff (!rst_n) &hold_ok && (!load_req_valid || pending_ok));
  jq_slot_order: assert property (@(posedge clk) disable iff (!rst_n) !load_fire || costs_q[load_req.job] || load_in_order);
  jq_load_costs: assert property (@(posedge clk) disable iff (!rst_n) !load_req_valid || load_costs_ok);
  jq_record_costs: assert property (@(posedge clk) disable iff (!rst_n) !cpl_data_fire || record_costs_ok);
  jq_record_once: assert property (@(posedge clk) disable iff (!rst_n) !cpl_req_fire || record_ok);
  jq_record_fields: assert property (@(posedge clk) disable iff (!rst_n) !cpl_data_fire || record_data_ok);
  jq_reuse: assert property (@(posedge clk) disable iff (!rst_n) !alloc_valid || alloc_ok);
  jq_record_owed: assert property (@(posedge clk) disable iff (!rst_n) !arrive_owed);
  jq_record_kept: assert property (@(posedge clk) disable iff (!rst_n) &record_kept);
  jq_slot_single: assert property (@(posedge clk) disable iff (!rst_n) !slot_shared);
  jq_offset: assert property (@(posedge clk) disable iff (!rst_n) !dec_fire || offset_ok);
`else
  /* verilator lint_off SYNCASYNCNET */
  env_alloc: assume property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> state_q[alloc_job] == Free)
  else $error("kl_jobq_props: job %0d allocated while in use", alloc_job);

  env_arrive: assume property (@(posedge clk) disable iff (!rst_n)
      arrive_valid |-> state_q[arrive_job] == Fetch && arrive_ring == ring_q[arrive_job] && !(arrive_good && arrive_drop))
  else $error("kl_jobq_props: descriptor for job %0d that is not fetching", arrive_job);

  env_load: assume property (@(posedge clk) disable iff (!rst_n) load_rsp_valid |-> in_load_q[load_rsp.job])
  else $error("kl_jobq_props: load response for job %0d that is not loading", load_rsp.job);

  env_dec: assume property (@(posedge clk) disable iff (!rst_n) dec_rsp_valid |-> in_dec_q[dec_rsp.job])
  else $error("kl_jobq_props: decode response for job %0d that is not decoding", dec_rsp.job);

  env_enc: assume property (@(posedge clk) disable iff (!rst_n) enc_rsp_valid |-> in_enc_q[enc_rsp.job])
  else $error("kl_jobq_props: encode response for job %0d that is not encoding", enc_rsp.job);

  env_ctx: assume property (@(posedge clk) disable iff (!rst_n) ctx_free.valid |-> ctx_in_dec_q[ctx_free.ctx])
  else $error("kl_jobq_props: context %0d freed while the decoder does not hold it", ctx_free.ctx);

  env_cpl: assume property (@(posedge clk) disable iff (!rst_n) cpl_wr_rsp_valid |-> cpl_answered_q != cpl_data_done_q)
  else $error("kl_jobq_props: completion write answered before its data");

  jq_slot_owner: assert property (@(posedge clk) disable iff (!rst_n) load_fire && !costs_q[load_req.job] |-> load_slot_free)
  else $error("kl_jobq_props: HARQ slot %0d given to job %0d while another job loads it", load_req.slot, load_req.job);

  jq_slot_hold: assert property (@(posedge clk) disable iff (!rst_n) load_req_valid |-> pending_ok)
  else $error("kl_jobq_props: load request for job %0d does not match its hold of slot %0d", load_req.job, load_req.slot);

  for (genvar job = 0; job < JOBS; job++) begin : g_hold_check
    jq_job_hold: assert property (@(posedge clk) disable iff (!rst_n)
        state_q[job] == Load || in_load_q[job] || in_dec_q[job] || in_enc_q[job] |-> hold_ok[job])
    else $error("kl_jobq_props: loading job %0d does not hold its slot alone", job);
  end

  jq_slot_order: assert property (@(posedge clk) disable iff (!rst_n) load_fire && !costs_q[load_req.job] |-> load_in_order)
  else $error("kl_jobq_props: job %0d loads slot %0d ahead of an older job on it", load_req.job, load_req.slot);

  jq_load_costs: assert property (@(posedge clk) disable iff (!rst_n) load_req_valid |-> load_costs_ok)
  else $error("kl_jobq_props: load request for job %0d has the wrong input kind", load_req.job);

  jq_record_costs: assert property (@(posedge clk) disable iff (!rst_n) cpl_data_fire |-> record_costs_ok)
  else $error("kl_jobq_props: symbol-cost job %0d recorded as combined", cpl_data_job_q);

  jq_record_once: assert property (@(posedge clk) disable iff (!rst_n) cpl_req_fire |-> record_ok)
  else $error("kl_jobq_props: second completion record for job %0d", cpl_wr_req.job);

  jq_record_fields: assert property (@(posedge clk) disable iff (!rst_n) cpl_data_fire |-> record_data_ok)
  else $error("kl_jobq_props: completion record of job %0d carries another descriptor", cpl_data_job_q);

  jq_reuse: assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> alloc_ok)
  else $error("kl_jobq_props: job %0d reused before its record was written", alloc_job);

  jq_record_owed: assert property (@(posedge clk) disable iff (!rst_n) arrive_valid && !arrive_drop |->
      !owes_record_q[arrive_job])
  else $error("kl_jobq_props: descriptor for job %0d while its last record is still owed", arrive_job);

  for (genvar job = 0; job < JOBS; job++) begin : g_record_check
    jq_record_kept: assert property (@(posedge clk) disable iff (!rst_n)
        owes_record_q[job] |-> state_q[job] != Free && state_q[job] != Fetch)
    else $error("kl_jobq_props: job %0d freed before its record was written", job);
  end

  jq_slot_single: assert property (@(posedge clk) disable iff (!rst_n) !slot_shared)
  else $error("kl_jobq_props: two jobs hold one HARQ slot between dispatch and release");

  // OFFSET when the code enables it, else CNP_OFFSET, as they were at descriptor read
  jq_offset: assert property (@(posedge clk) disable iff (!rst_n) dec_fire |-> offset_ok)
  else $error("kl_jobq_props: job %0d decodes with offset %0d, not the one of its descriptor read",
              dec_req.job, dec_req.offset);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

bind kl_jobq kl_jobq_props u_props (
    .job_slot_q(slot_q),
    .*
);
