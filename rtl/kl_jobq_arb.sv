// Dispatch arbiter of the job table. Each ring keeps its queued jobs in descriptor order, and
// the highest-priority ring whose head job can go takes one step (load, encode or abort). The
// step is registered and applied by the job table in the next cycle, and no step is picked in
// that cycle, so the ring heads, slots and contexts are current again at the next pick. The
// decoder gets the highest-priority job waiting for it, and aborts go to the units that hold
// the job. A symbol-cost job needs a context only, so its slot never holds it back.
module kl_jobq_arb
  import kl_pkg::*;
#(
    parameter type load_req_t = kl_load_req_t,
    parameter type dec_req_t  = kl_dec_req_t,
    parameter type enc_req_t  = kl_enc_req_t
) (
    input logic clk,
    input logic rst_n,

    input logic                    arrive_valid,
    input logic                    arrive_good,
    input logic    [RING_BITS-1:0] arrive_ring,
    input kl_job_t                 arrive_job,

    input logic     [      JOBS-1:0]                job_abort,
    input logic     [      JOBS-1:0]                job_abort_sent,
    input logic     [      JOBS-1:0]                job_encode,
    input logic     [      JOBS-1:0]                job_costs,
    input logic     [      JOBS-1:0]                job_combine,
    input logic     [      JOBS-1:0][RING_BITS-1:0] job_ring,
    input logic     [      JOBS-1:0][SLOT_BITS-1:0] job_slot,
    input logic     [      JOBS-1:0][     JOBS-1:0] job_wait,
    input logic     [      JOBS-1:0]                job_loading,
    input logic     [      JOBS-1:0]                job_dec_waiting,
    input logic     [      JOBS-1:0]                job_decoding,
    input logic     [HARQ_SLOTS-1:0]                slot_held,
    input logic     [HARQ_SLOTS-1:0]                inv_pending,
    input logic                                     ctx_avail,
    input logic     [  CTX_BITS-1:0]                ctx_pick,
    input logic     [      JOBS-1:0][CODE_BITS-1:0] job_code,
    input logic     [      JOBS-1:0][          1:0] job_rv,
    input logic     [      JOBS-1:0][ITER_BITS-1:0] job_iter,
    input logic     [      JOBS-1:0][COST_BITS-1:0] job_offset,
    input logic     [      JOBS-1:0][   E_BITS-1:0] job_e_bits,
    input kl_addr_t [      JOBS-1:0]                job_in_addr,
    input kl_addr_t [      JOBS-1:0]                job_out_addr,
    input logic     [      JOBS-1:0][ CTX_BITS-1:0] job_ctx,

    output logic [RINGS-1:0] ring_blocked,

    output logic                    action_load,
    output logic                    action_encode,
    output logic                    action_abort,
    output logic                    action_invalidate,
    output kl_job_t                 action_job,
    output logic    [SLOT_BITS-1:0] action_slot,

    output logic    dec_pick,
    output kl_job_t dec_pick_job,
    output logic    dec_wait_abort,
    output kl_job_t dec_wait_abort_job,
    output logic    load_abort_pick,
    output kl_job_t load_abort_job,
    output logic    dec_abort_pick,
    output kl_job_t dec_abort_job,

    output load_req_t load_req,
    output logic load_req_valid,
    input logic load_req_ready,
    output kl_abort_t load_abort,
    output enc_req_t enc_req,
    output logic enc_req_valid,
    input logic enc_req_ready,
    output dec_req_t dec_req,
    output logic dec_req_valid,
    input logic dec_req_ready,
    output kl_abort_t dec_abort
);

  localparam int unsigned OrderBits = $clog2(JOBS);

  // ring order
  logic [RINGS-1:0][JOBS-1:0][JOB_BITS-1:0] order_q;
  logic [RINGS-1:0][OrderBits-1:0] order_head_q;
  logic [RINGS-1:0][OrderBits:0] order_count_q;
  logic [RINGS-1:0] order_pop;
  logic [RINGS-1:0][JOB_BITS-1:0] head_job;
  logic [RINGS-1:0][JOB_BITS-1:0] head_job_q;

  // head steps
  logic [JOBS-1:0] job_slot_free;
  logic [JOBS-1:0] job_inv_pending;
  logic [RINGS-1:0] ring_load;
  logic [RINGS-1:0] ring_encode;
  logic [RINGS-1:0] ring_abort;
  logic [RINGS-1:0] ring_invalidate;
  logic [RINGS-1:0] ring_step;
  logic [RINGS-1:0] grant;
  logic [RINGS-1:0][SLOT_BITS-1:0] head_slot;
  logic step_pending_q;
  logic [RINGS-1:0] grant_q;

  // ring order of the queued jobs
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_order
    logic push;
    logic [OrderBits-1:0] push_slot;

    assign push = arrive_valid && arrive_good && arrive_ring == RING_BITS'(ring);
    assign push_slot = order_head_q[ring] + OrderBits'(order_count_q[ring]);
    assign head_job[ring] = head_job_q[ring];

    // The head job is kept in its own register, so the dispatch does not wait on the queue read.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        order_head_q[ring]  <= '0;
        order_count_q[ring] <= '0;
        head_job_q[ring]    <= '0;
      end else begin
        if (push && order_count_q[ring] == (OrderBits + 1)'(order_pop[ring])) begin
          head_job_q[ring] <= arrive_job;
        end else if (order_pop[ring]) begin
          head_job_q[ring] <= order_q[ring][order_head_q[ring]+1'b1];
        end
        if (order_pop[ring]) begin
          order_head_q[ring] <= order_head_q[ring] + 1'b1;
        end
        order_count_q[ring] <= order_count_q[ring] + (OrderBits + 1)'(push) -
            (OrderBits + 1)'(order_pop[ring]);
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        order_q[ring][push_slot] <= arrive_job;
      end
    end
  end

  // Slot checks are made for every job in parallel and only then selected by the ring heads,
  // because looking them up behind the head pointer was the longest path of the job table.
  always_comb begin
    for (int unsigned job = 0; job < JOBS; job++) begin
      job_slot_free[job]   = job_wait[job] == '0 && !slot_held[job_slot[job]];
      job_inv_pending[job] = inv_pending[job_slot[job]];
    end
  end

  // what each ring head can do this cycle
  always_comb begin
    for (int unsigned ring = 0; ring < RINGS; ring++) begin
      kl_job_t job;
      logic queued;
      logic slot_free;
      job = head_job[ring];
      queued = order_count_q[ring] != '0;
      slot_free = job_slot_free[job];
      head_slot[ring] = job_slot[job];
      ring_load[ring] = 1'b0;
      ring_encode[ring] = 1'b0;
      ring_abort[ring] = 1'b0;
      ring_invalidate[ring] = 1'b0;
      ring_blocked[ring] = 1'b0;
      if (queued) begin
        if (job_abort[job] && (job_encode[job] || job_combine[job] || job_costs[job])) begin
          ring_abort[ring] = 1'b1;
        end else if (job_abort[job]) begin
          ring_blocked[ring] = !slot_free;
          ring_abort[ring] = slot_free;
          ring_invalidate[ring] = slot_free;
        end else if (job_encode[job]) begin
          ring_encode[ring] = !enc_req_valid;
        end else if (job_costs[job]) begin
          ring_load[ring] = ctx_avail && !load_req_valid;
        end else begin
          ring_blocked[ring] = !slot_free || job_inv_pending[job];
          ring_load[ring] = slot_free && !job_inv_pending[job] && ctx_avail && !load_req_valid;
        end
      end
    end
  end

  // strict ring priority, one step a cycle
  assign ring_step = step_pending_q ? '0 : ring_load | ring_encode | ring_abort;

  always_comb begin
    grant = '0;
    for (int ring = RINGS - 1; ring >= 0; ring--) begin
      if (ring_step[ring]) begin
        grant = '0;
        grant[ring] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_pending_q <= 1'b0;
      grant_q <= '0;
      action_load <= 1'b0;
      action_encode <= 1'b0;
      action_abort <= 1'b0;
      action_invalidate <= 1'b0;
    end else begin
      step_pending_q <= |grant;
      grant_q <= grant;
      action_load <= |(grant & ring_load);
      action_encode <= |(grant & ring_encode);
      action_abort <= |(grant & ring_abort);
      action_invalidate <= |(grant & ring_invalidate);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned ring = 0; ring < RINGS; ring++) begin
      if (grant[ring]) begin
        action_job  <= head_job[ring];
        action_slot <= head_slot[ring];
      end
    end
  end

  assign order_pop = grant_q;

  // Decoder slots are offered only while one is free, so the request is taken at once and a
  // job that still waits can be aborted.
  always_comb begin
    dec_wait_abort = 1'b0;
    dec_wait_abort_job = '0;
    for (int job = JOBS - 1; job >= 0; job--) begin
      if (job_dec_waiting[job] && job_abort[job]) begin
        dec_wait_abort = 1'b1;
        dec_wait_abort_job = JOB_BITS'(job);
      end
    end

    dec_pick = 1'b0;
    dec_pick_job = '0;
    for (int ring = RINGS - 1; ring >= 0; ring--) begin
      logic found;
      kl_job_t first;
      found = 1'b0;
      first = '0;
      for (int job = JOBS - 1; job >= 0; job--) begin
        if (job_dec_waiting[job] && !job_abort[job] && job_ring[job] == RING_BITS'(ring)) begin
          found = 1'b1;
          first = JOB_BITS'(job);
        end
      end
      if (found) begin
        dec_pick = 1'b1;
        dec_pick_job = first;
      end
    end
    dec_pick = dec_pick && !dec_req_valid && dec_req_ready;
  end

  // aborts to the units, held back while the request to that unit is still pending
  always_comb begin
    load_abort_pick = 1'b0;
    load_abort_job  = '0;
    dec_abort_pick  = 1'b0;
    dec_abort_job   = '0;
    for (int job = JOBS - 1; job >= 0; job--) begin
      if (job_loading[job] && job_abort[job] && !job_abort_sent[job] &&
          !(load_req_valid && load_req.job == JOB_BITS'(job))) begin
        load_abort_pick = 1'b1;
        load_abort_job  = JOB_BITS'(job);
      end
      if (job_decoding[job] && job_abort[job] && !job_abort_sent[job] &&
          !(dec_req_valid && dec_req.job == JOB_BITS'(job))) begin
        dec_abort_pick = 1'b1;
        dec_abort_job  = JOB_BITS'(job);
      end
    end
  end

  // abort and requests to the units
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_abort <= '0;
      dec_abort  <= '0;
    end else begin
      load_abort.valid <= load_abort_pick;
      load_abort.job <= load_abort_job;
      dec_abort.valid <= dec_abort_pick;
      dec_abort.job <= dec_abort_job;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_req_valid <= 1'b0;
      enc_req_valid  <= 1'b0;
      dec_req_valid  <= 1'b0;
    end else begin
      if (action_load) begin
        load_req_valid <= 1'b1;
      end else if (load_req_ready) begin
        load_req_valid <= 1'b0;
      end
      if (action_encode) begin
        enc_req_valid <= 1'b1;
      end else if (enc_req_ready) begin
        enc_req_valid <= 1'b0;
      end
      if (dec_pick) begin
        dec_req_valid <= 1'b1;
      end else if (dec_req_ready) begin
        dec_req_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (action_load) begin
      load_req.job <= action_job;
      load_req.code <= job_code[action_job];
      load_req.rv <= job_rv[action_job];
      load_req.slot <= action_slot;
      load_req.combine <= job_combine[action_job];
      load_req.costs <= job_costs[action_job];
      load_req.ctx <= ctx_pick;
      load_req.in_addr <= job_in_addr[action_job];
      load_req.e_bits <= job_e_bits[action_job];
    end
    if (action_encode) begin
      enc_req.job <= action_job;
      enc_req.code <= job_code[action_job];
      enc_req.rv <= job_rv[action_job];
      enc_req.in_addr <= job_in_addr[action_job];
      enc_req.out_addr <= job_out_addr[action_job];
      enc_req.e_bits <= job_e_bits[action_job];
    end
    if (dec_pick) begin
      dec_req.job <= dec_pick_job;
      dec_req.code <= job_code[dec_pick_job];
      dec_req.ctx <= job_ctx[dec_pick_job];
      dec_req.iter_limit <= job_iter[dec_pick_job];
      dec_req.offset <= job_offset[dec_pick_job];
      dec_req.out_addr <= job_out_addr[dec_pick_job];
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("kl_jobq_arb: more than one ring granted");

  assert property (@(posedge clk) disable iff (!rst_n) grant_q != '0 |-> grant == '0)
  else $error("kl_jobq_arb: step picked while the last one is applied");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot(
      grant_q
  ) == $onehot(
      {action_load, action_encode, action_abort}
  ))
  else $error("kl_jobq_arb: registered step does not match its grant");

  assert property (@(posedge clk) disable iff (!rst_n)
      action_load |-> (job_costs[action_job] || !slot_held[action_slot]) && ctx_avail)
  else $error("kl_jobq_arb: load dispatched onto a held slot or without a context");

  assert property (@(posedge clk) disable iff (!rst_n) action_invalidate |-> action_abort)
  else $error("kl_jobq_arb: slot invalidate without an abort");

  assert property (@(posedge clk) disable iff (!rst_n)
      dec_pick |-> job_dec_waiting[dec_pick_job] && !job_abort[dec_pick_job])
  else $error("kl_jobq_arb: job %0d sent to the decoder while not waiting for it", dec_pick_job);

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_order_check
    assert property (@(posedge clk) disable iff (!rst_n)
        order_count_q[ring] != '0 |-> head_job_q[ring] == order_q[ring][order_head_q[ring]])
    else $error("kl_jobq_arb: ring %0d head register differs from its queue", ring);

    assert property (@(posedge clk) disable iff (!rst_n)
        order_count_q[ring] <= (OrderBits + 1)'(JOBS))
    else $error("kl_jobq_arb: ring %0d order queue overflow", ring);

    assert property (@(posedge clk) disable iff (!rst_n)
        order_pop[ring] |-> order_count_q[ring] != '0)
    else $error("kl_jobq_arb: ring %0d order queue underflow", ring);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
