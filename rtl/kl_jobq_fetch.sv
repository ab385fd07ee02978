// Descriptor fetch for the four submission rings. Each cycle we pick the highest-priority
// ring that has a descriptor to read and room in the job table, allocate a job for it and
// issue a 32-byte read, so several reads are in flight to cover the memory latency. The
// descriptors come back in issue order. Each one advances its ring's tail and is checked and
// handed to the job table, and a read error pauses the ring and drops the reads behind it,
// which are issued again once software re-enables the ring.
module kl_jobq_fetch
  import kl_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter type req_t = kl_dma_req_t,
    parameter type rdata_t = kl_dma_rdata_t,
    parameter int unsigned MaxReads = 4,
    localparam int unsigned IndexBits = 15
) (
    input logic clk,
    input logic rst_n,

    input kl_addr_t [RINGS-1:0]                ring_base,
    input logic     [RINGS-1:0][          3:0] ring_size,
    input logic     [RINGS-1:0][IndexBits-1:0] ring_head,
    input logic     [RINGS-1:0]                ring_enable,
    input logic     [RINGS-1:0]                ring_reset,
    input logic                                flush_valid,
    input logic     [RINGS-1:0]                flush_mask,
    input logic     [CODES-1:0]                code_valid,
    input logic     [CODES-1:0][          3:0] code_aligned,

    output logic [RINGS-1:0][IndexBits-1:0] ring_tail,
    output logic [RINGS-1:0]                ring_disable,
    output logic                            desc_err,

    input  logic    [     JOBS-1:0] job_free,
    input  logic    [    RINGS-1:0] ring_has_room,
    input  logic    [    RINGS-1:0] ring_blocked,
    output logic                    alloc_valid,
    output kl_job_t                 alloc_job,
    output logic    [RING_BITS-1:0] alloc_ring,

    output logic                       arrive_valid,
    output kl_job_t                    arrive_job,
    output logic                       arrive_good,
    output logic                       arrive_drop,
    output kl_status_t                 arrive_status,
    output logic       [RING_BITS-1:0] arrive_ring,
    output logic       [IndexBits-1:0] arrive_index,
    output kl_desc_t                   arrive_desc,

    output req_t   rd_req,
    output logic   rd_req_valid,
    input  logic   rd_req_ready,
    input  rdata_t rd_data,
    input  logic   rd_data_valid,
    output logic   rd_data_ready
);

  localparam int unsigned DescBytes = 32;
  localparam int unsigned LenBits = $bits(rd_req.len);
  localparam int unsigned DescShift = $clog2(DescBytes);
  localparam int unsigned ReadBits = $clog2(MaxReads + 1);
  localparam int unsigned OrderBits = $clog2(JOBS);

  // ring pointers
  logic [RINGS-1:0][IndexBits-1:0] fetch_q;
  logic [RINGS-1:0][IndexBits-1:0] tail_q;
  logic [RINGS-1:0][IndexBits-1:0] flush_end_q;
  logic [RINGS-1:0] flushing_q;
  logic [RINGS-1:0] flush_held_q;
  logic [RINGS-1:0] flush_open;
  logic [RINGS-1:0][IndexBits-1:0] index_mask;
  logic [RINGS-1:0][IndexBits-1:0] head_index_q;
  logic [RINGS-1:0] eligible;
  logic [RINGS-1:0] flush_fetch;

  // issue pipeline
  logic pick_valid;
  logic [RING_BITS-1:0] pick_ring;
  kl_job_t pick_job;
  logic any_free;
  logic select_valid_q;
  kl_addr_t select_base_q;
  logic [IndexBits-1:0] select_index_q;
  kl_job_t select_job_q;
  logic select_move;
  logic addr_valid_q;
  logic [31:0] addr_low_q;
  logic addr_carry_q;
  logic [31:0] addr_high_base_q;
  kl_job_t addr_job_q;
  logic addr_move;
  logic [ReadBits-1:0] reads_q;

  // per-job fetch state
  logic [JOBS-1:0][RING_BITS-1:0] job_ring_q;
  logic [JOBS-1:0][IndexBits-1:0] job_index_q;
  logic [JOBS-1:0] job_flush_q;
  logic [JOBS-1:0] job_drop_q;
  logic [JOBS-1:0] job_notail_q;
  logic [JOBS-1:0] job_reading_q;
  logic [JOBS-1:0] job_catch_q;
  logic issued_q;
  kl_job_t issued_job_q;
  logic [JOBS-1:0] flush_catch;
  logic flush_pick;
  logic flush_beat;

  // issue order
  logic [JOBS-1:0][JOB_BITS-1:0] order_q;
  logic [OrderBits-1:0] order_head_q;
  logic [OrderBits-1:0] order_tail_q;
  kl_job_t beat_job;

  // returning beats
  logic second_beat_q;
  logic beat_err_q;
  logic [DATA_BITS-1:0] first_beat_q;
  logic beat_last;
  logic beat_err;
  kl_desc_t beat_desc;
  logic desc_bad;
  logic desc_costs;
  logic desc_unaligned;
  logic unused_count;

  // arrival
  logic arrive_q;
  kl_job_t arrive_job_q;
  logic arrive_good_q;
  logic arrive_drop_q;
  logic arrive_notail_q;
  logic arrive_error_q;
  kl_status_t arrive_status_q;
  kl_desc_t arrive_desc_q;
  logic [RING_BITS-1:0] arrive_ring_q;
  logic [IndexBits-1:0] arrive_index_q;
  logic [IndexBits-1:0] tail_next;
  logic pause;

  // ring choice
  always_comb begin
    for (int unsigned ring = 0; ring < RINGS; ring++) begin
      index_mask[ring] = IndexBits'((1 << ring_size[ring]) - 1);
      flush_fetch[ring] = flushing_q[ring] && fetch_q[ring] != flush_end_q[ring];
      flush_open[ring] = flush_held_q[ring] && tail_q[ring] != flush_end_q[ring];
      eligible[ring] = ring_has_room[ring] && (flush_fetch[ring] || (!flushing_q[ring] &&
          ring_enable[ring] && !ring_blocked[ring] &&
          fetch_q[ring] != head_index_q[ring]));
    end
  end

  assign any_free = |job_free;
  assign addr_move = addr_valid_q && (!rd_req_valid || rd_req_ready);
  assign select_move = select_valid_q && (!addr_valid_q || addr_move);

  always_comb begin
    pick_ring  = '0;
    pick_valid = 1'b0;
    for (int ring = RINGS - 1; ring >= 0; ring--) begin
      if (eligible[ring]) begin
        pick_ring  = RING_BITS'(ring);
        pick_valid = 1'b1;
      end
    end
    pick_job = '0;
    for (int job = JOBS - 1; job >= 0; job--) begin
      if (job_free[job]) begin
        pick_job = JOB_BITS'(job);
      end
    end
    // A free stage anywhere in the issue pipeline lets it take a pick whatever the read ready
    // does, which keeps the ready input off the allocation path.
    pick_valid = pick_valid && any_free && reads_q < ReadBits'(MaxReads) &&
        !(select_valid_q && addr_valid_q && rd_req_valid);
  end

  assign alloc_valid = pick_valid;
  assign alloc_job   = pick_job;
  assign alloc_ring  = pick_ring;

  // read issue
  // The pick only registers the ring's base and index, and the address add runs in the two
  // stages after it. Adding in the pick cycle put the room count, the ring priority and a
  // 32-bit add on one path, which missed the clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid_q <= 1'b0;
      addr_valid_q   <= 1'b0;
      rd_req_valid   <= 1'b0;
    end else begin
      if (pick_valid) begin
        select_valid_q <= 1'b1;
      end else if (select_move) begin
        select_valid_q <= 1'b0;
      end
      if (select_move) begin
        addr_valid_q <= 1'b1;
      end else if (addr_move) begin
        addr_valid_q <= 1'b0;
      end
      if (addr_move) begin
        rd_req_valid <= 1'b1;
      end else if (rd_req_ready) begin
        rd_req_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      select_base_q  <= ring_base[pick_ring];
      select_index_q <= fetch_q[pick_ring];
      select_job_q   <= pick_job;
    end
    if (select_move) begin
      {addr_carry_q, addr_low_q} <= 33'(select_base_q[31:0]) + 33'({select_index_q, DescShift'(0)});
      addr_high_base_q <= select_base_q[63:32];
      addr_job_q <= select_job_q;
    end
    if (addr_move) begin
      rd_req.addr <= {addr_high_base_q + 32'(addr_carry_q), addr_low_q};
      rd_req.len  <= LenBits'(DescBytes);
      rd_req.job  <= addr_job_q;
    end
  end

  // reads in flight and their order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
      order_head_q <= '0;
      order_tail_q <= '0;
    end else begin
      reads_q <= reads_q + ReadBits'(pick_valid) - ReadBits'(rd_data_valid && beat_last);
      if (pick_valid) begin
        order_tail_q <= order_tail_q + 1'b1;
      end
      if (rd_data_valid && beat_last) begin
        order_head_q <= order_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      order_q[order_tail_q] <= pick_job;
    end
  end

  assign beat_job = order_q[order_head_q];

  // reads a flush still catches
  // FLUSH arrives the cycle after its register write, so a read taken in the write cycle is
  // still caught through issued_q. Only reads taken before the write run normally.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= 1'b0;
    end else begin
      issued_q <= rd_req_valid && rd_req_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_req_valid && rd_req_ready) begin
      issued_job_q <= rd_req.job;
    end
  end

  always_comb begin
    for (int unsigned job = 0; job < JOBS; job++) begin
      flush_catch[job] = flush_valid && job_catch_q[job] && flush_mask[job_ring_q[job]];
    end
  end

  assign flush_pick = flush_fetch[pick_ring] || (flush_valid && flush_mask[pick_ring]);
  assign flush_beat = job_flush_q[beat_job] || flush_catch[beat_job];

  // per-job state, the drop and no-tail marks cover every read still out for the ring
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_reading_q <= '0;
      job_catch_q <= '0;
      job_drop_q <= '0;
      job_notail_q <= '0;
      job_flush_q <= '0;
    end else begin
      for (int unsigned job = 0; job < JOBS; job++) begin
        if (pick_valid && pick_job == JOB_BITS'(job)) begin
          job_reading_q[job] <= 1'b1;
          job_catch_q[job] <= 1'b1;
          job_flush_q[job] <= flush_pick;
          job_drop_q[job] <= pause && arrive_ring_q == pick_ring;
          job_notail_q[job] <= ring_reset[pick_ring];
        end else begin
          if (rd_data_valid && beat_last && beat_job == JOB_BITS'(job)) begin
            job_reading_q[job] <= 1'b0;
          end
          if (issued_q && issued_job_q == JOB_BITS'(job)) begin
            job_catch_q[job] <= 1'b0;
          end
          if (flush_catch[job]) begin
            job_flush_q[job] <= 1'b1;
          end
          if (pause && job_reading_q[job] && job_ring_q[job] == arrive_ring_q) begin
            job_drop_q[job] <= 1'b1;
          end
          if (job_reading_q[job] && ring_reset[job_ring_q[job]]) begin
            job_notail_q[job] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      job_ring_q[pick_job]  <= pick_ring;
      job_index_q[pick_job] <= fetch_q[pick_ring];
    end
  end

  // beats
  assign rd_data_ready = 1'b1;
  assign unused_count = ^{rd_data.count, rd_data.job};
  assign beat_last = rd_data.last;
  assign beat_err = beat_err_q || rd_data.err;
  assign beat_desc = kl_desc_t'({rd_data.data, first_beat_q});
  assign desc_costs = beat_desc.op == 2'(KL_OP_COSTS);
  assign desc_bad = beat_desc.op > 2'(KL_OP_COSTS) || beat_desc.iter_limit > 5'(Cfg.max_iter) ||
      beat_desc.e_bits == '0 || beat_desc.e_bits > 16'(Cfg.max_e) ||
      (desc_costs && (beat_desc.combine || beat_desc.e_bits > 16'(Cfg.max_cost_e)));

  // needs a valid code, so it is checked after BAD_CODE
  assign desc_unaligned = desc_costs && !code_aligned[beat_desc.code][beat_desc.rv];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_beat_q <= 1'b0;
      beat_err_q <= 1'b0;
    end else if (rd_data_valid) begin
      second_beat_q <= !beat_last;
      beat_err_q <= !beat_last && beat_err;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_data_valid && !second_beat_q) begin
      first_beat_q <= rd_data.data;
    end
  end

  // checks, in the order of the status codes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_q <= 1'b0;
    end else begin
      arrive_q <= rd_data_valid && beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_data_valid && beat_last) begin
      arrive_job_q <= beat_job;
      arrive_ring_q <= job_ring_q[beat_job];
      arrive_index_q <= job_index_q[beat_job];
      arrive_drop_q <= job_drop_q[beat_job] || (pause && arrive_ring_q == job_ring_q[beat_job]);
      arrive_notail_q <= job_notail_q[beat_job] || ring_reset[job_ring_q[beat_job]];
      arrive_error_q <= beat_err || !second_beat_q;
      arrive_desc_q <= beat_desc;
      arrive_good_q <= 1'b0;
      if (beat_err || !second_beat_q) begin
        arrive_status_q   <= KL_ST_DESC_ERR;
        arrive_desc_q.tag <= '0;
      end else if (flush_beat) begin
        arrive_status_q <= KL_ST_FLUSHED;
      end else if (desc_bad) begin
        arrive_status_q <= KL_ST_BAD_DESC;
      end else if (!code_valid[beat_desc.code]) begin
        arrive_status_q <= KL_ST_BAD_CODE;
      end else if (desc_unaligned) begin
        arrive_status_q <= KL_ST_BAD_DESC;
      end else begin
        arrive_status_q <= KL_ST_OK;
        arrive_good_q   <= 1'b1;
      end
    end
  end

  assign pause = arrive_q && !arrive_drop_q && !arrive_notail_q && arrive_error_q;
  assign tail_next = (tail_q[arrive_ring_q] + 1'b1) & index_mask[arrive_ring_q];

  // ring pointers
  // RING_HEAD is taken a cycle late through head_index_q, to keep the size mask off the pick
  // path. It reads as a write that landed a cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_index_q <= '0;
    end else begin
      for (int unsigned ring = 0; ring < RINGS; ring++) begin
        head_index_q[ring] <= ring_reset[ring] ? '0 : ring_head[ring] & index_mask[ring];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q <= '0;
      tail_q <= '0;
      flush_end_q <= '0;
      flushing_q <= '0;
      flush_held_q <= '0;
    end else begin
      for (int unsigned ring = 0; ring < RINGS; ring++) begin
        if (pick_valid && pick_ring == RING_BITS'(ring)) begin
          fetch_q[ring] <= (fetch_q[ring] + 1'b1) & index_mask[ring];
        end
        if (flushing_q[ring] && !flush_fetch[ring]) begin
          flushing_q[ring] <= 1'b0;
        end
        if (!flush_open[ring]) begin
          flush_held_q[ring] <= 1'b0;
        end

        // We hold a FLUSH range until the tail reaches its end, not just until the fetch does,
        // so a rewind after a read error inside it reads the rest as flushed again, whether or
        // not the ring is enabled.
        if (arrive_q && !arrive_drop_q && !arrive_notail_q &&
            arrive_ring_q == RING_BITS'(ring)) begin
          tail_q[ring] <= tail_next;
          if (pause) begin
            fetch_q[ring] <= tail_next;
            flushing_q[ring] <= flush_open[ring];
          end
        end

        if (flush_valid && flush_mask[ring]) begin
          flushing_q[ring]   <= 1'b1;
          flush_held_q[ring] <= 1'b1;
          flush_end_q[ring]  <= ring_head[ring] & index_mask[ring];
        end

        if (ring_reset[ring]) begin
          fetch_q[ring] <= '0;
          tail_q[ring] <= '0;
          flushing_q[ring] <= 1'b0;
          flush_held_q[ring] <= 1'b0;
        end
      end
    end
  end

  assign ring_tail = tail_q;

  always_comb begin
    ring_disable = '0;
    if (arrive_q && !arrive_drop_q && arrive_error_q) begin
      ring_disable[arrive_ring_q] = 1'b1;
    end
  end

  assign desc_err = arrive_q && !arrive_drop_q && arrive_error_q;

  // to the job table
  assign arrive_valid = arrive_q;
  assign arrive_job = arrive_job_q;
  assign arrive_good = arrive_good_q && !arrive_drop_q;
  assign arrive_drop = arrive_drop_q;
  assign arrive_status = arrive_status_q;
  assign arrive_ring = arrive_ring_q;
  assign arrive_index = arrive_index_q;
  assign arrive_desc = arrive_desc_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid && !rd_req_ready |=>
      rd_req_valid && $stable(
      rd_req
  ))
  else $error("kl_jobq_fetch: descriptor read request dropped before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) pick_valid && select_valid_q |-> select_move)
  else $error("kl_jobq_fetch: pick overwrote a stalled address stage");

  assert property (@(posedge clk) disable iff (!rst_n) reads_q <= ReadBits'(MaxReads))
  else $error("kl_jobq_fetch: more descriptor reads out than allowed");

  assert property (@(posedge clk) disable iff (!rst_n) rd_data_valid |-> reads_q != '0)
  else $error("kl_jobq_fetch: descriptor data with no read out");

  assert property (@(posedge clk) disable iff (!rst_n) rd_data_valid |-> rd_data.job == beat_job)
  else $error("kl_jobq_fetch: descriptor data out of issue order");

  assert property (@(posedge clk) disable iff (!rst_n) rd_data_valid |-> job_reading_q[beat_job])
  else $error("kl_jobq_fetch: descriptor data for a job that is not reading");

  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> job_free[pick_job] &&
      !job_reading_q[pick_job])
  else $error("kl_jobq_fetch: allocated a job that is in use");

  assert property (@(posedge clk) disable iff (!rst_n) issued_q |-> job_catch_q[issued_job_q])
  else $error("kl_jobq_fetch: read taken last cycle is no longer open to a flush");

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_flush_check
    assert property (@(posedge clk) disable iff (!rst_n) flush_fetch[ring] |-> flush_held_q[ring])
    else $error("kl_jobq_fetch: ring %0d reads flushed descriptors outside a held range", ring);

    assert property (@(posedge clk) disable iff (!rst_n)
        flush_held_q[ring] && !flush_open[ring] |-> !flush_fetch[ring])
    else $error("kl_jobq_fetch: ring %0d released its flush range with flushed reads left", ring);
  end

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
