// Completion writer. Done jobs are taken round robin while the completion ring is enabled
// and has a free entry and the histogram unit is ready, and each record is written as one
// 16-byte beat at the producer index.
// Several writes can be out at once, and since they share one write ID their responses return
// in order, so we advance CPL_HEAD and retire the job one response at a time. A CPL_SIZE write
// restarts the ring at index 0, and writes still out at that moment retire without moving the
// new head.
module kl_jobq_cpl
  import kl_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter type req_t = kl_dma_req_t,
    parameter type wdata_t = kl_dma_wdata_t,
    parameter type wrsp_t = kl_dma_wrsp_t,
    parameter int unsigned MaxWrites = 4,
    localparam int unsigned IndexBits = 15
) (
    input logic clk,
    input logic rst_n,

    input  kl_addr_t                 cpl_base,
    input  logic     [          3:0] cpl_size,
    input  logic     [IndexBits-1:0] cpl_tail,
    input  logic                     cpl_enable,
    input  logic                     cpl_reset,
    output logic     [IndexBits-1:0] cpl_head,

    input  logic    [JOBS-1:0] job_done,
    input  logic    event_ready,
    output logic    take_valid,
    output kl_job_t take_job,
    input  kl_cpl_t take_record,

    output logic    retire_valid,
    output kl_job_t retire_job,
    output logic    retire_err,

    output req_t   wr_req,
    output logic   wr_req_valid,
    input  logic   wr_req_ready,
    output wdata_t wr_data,
    output logic   wr_data_valid,
    input  logic   wr_data_ready,
    input  wrsp_t  wr_rsp,
    input  logic   wr_rsp_valid,
    output logic   wr_rsp_ready
);

  localparam int unsigned RecordBytes = 16;
  localparam int unsigned LenBits = $bits(wr_req.len);
  localparam int unsigned RecordShift = $clog2(RecordBytes);
  localparam int unsigned WriteBits = $clog2(MaxWrites + 1);
  localparam int unsigned SlotBits = $clog2(MaxWrites);

  logic [IndexBits-1:0] index_mask;
  logic [IndexBits-1:0] issue_q;
  logic [IndexBits-1:0] issue_next;
  logic issue_phase_q;
  logic [IndexBits-1:0] head_q;
  logic [WriteBits-1:0] writes_q;
  logic ring_full;
  logic room_q;
  logic take_ready;
  logic [JOB_BITS-1:0] take_rr_q;

  logic addr_valid_q;
  logic [31:0] addr_low_q;
  logic addr_carry_q;
  logic [31:0] addr_high_base_q;
  kl_job_t addr_job_q;
  kl_cpl_t addr_record_q;
  logic addr_move;
  logic beat_pending_q;
  kl_cpl_t beat_record_q;
  logic write_busy;

  logic [MaxWrites-1:0][JOB_BITS-1:0] out_job_q;
  logic [MaxWrites-1:0] out_stale_q;
  logic [SlotBits-1:0] out_head_q;
  logic [SlotBits-1:0] out_tail_q;
  logic response;
  logic unused_rsp_job;

  // ring space, counting records taken but not yet answered
  assign index_mask = IndexBits'((1 << cpl_size) - 1);
  assign issue_next = (issue_q + 1'b1) & index_mask;
  assign ring_full = issue_next == (cpl_tail & index_mask);
  assign take_ready = room_q && cpl_enable && writes_q < WriteBits'(MaxWrites) && !addr_valid_q &&
      event_ready;

  // The room check is registered to keep the ring registers off the take path. It lags the
  // issue index by a cycle, but a take always sets addr_valid_q, which covers that cycle.
  // ENABLE also gates the take directly, so no record is taken in the cycle after it clears.
  // The histogram unit's ready comes from its own register and gates every take, because
  // an event must go out in the cycle its record starts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= 1'b0;
    end else begin
      room_q <= cpl_enable && !ring_full;
    end
  end

  // done jobs taken round robin
  always_comb begin
    take_job   = '0;
    take_valid = 1'b0;
    for (int step = JOBS - 1; step >= 0; step--) begin
      if (job_done[take_rr_q+JOB_BITS'(step)]) begin
        take_job   = take_rr_q + JOB_BITS'(step);
        take_valid = 1'b1;
      end
    end
    take_valid = take_valid && take_ready;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_rr_q <= '0;
    end else if (take_valid) begin
      take_rr_q <= take_job + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= '0;
      issue_phase_q <= 1'b1;
      head_q <= '0;
      writes_q <= '0;
      out_head_q <= '0;
      out_tail_q <= '0;
      out_stale_q <= '0;
    end else begin
      writes_q <= writes_q + WriteBits'(take_valid) - WriteBits'(response);
      if (take_valid) begin
        issue_q <= issue_next;
        if (issue_next == '0) begin
          issue_phase_q <= !issue_phase_q;
        end
        out_tail_q <= out_tail_q + 1'b1;
        out_stale_q[out_tail_q] <= 1'b0;
      end
      if (response) begin
        out_head_q <= out_head_q + 1'b1;
        if (!out_stale_q[out_head_q]) begin
          head_q <= (head_q + 1'b1) & index_mask;
        end
      end
      if (cpl_reset) begin
        issue_q <= '0;
        issue_phase_q <= 1'b1;
        head_q <= '0;
        out_stale_q <= '1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_valid) begin
      out_job_q[out_tail_q] <= take_job;
    end
  end

  // address add split over two stages, then request and beat
  assign write_busy = wr_req_valid || beat_pending_q || wr_data_valid;
  assign addr_move  = addr_valid_q && !write_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_valid_q   <= 1'b0;
      wr_req_valid   <= 1'b0;
      beat_pending_q <= 1'b0;
      wr_data_valid  <= 1'b0;
    end else begin
      if (take_valid) begin
        addr_valid_q <= 1'b1;
      end else if (addr_move) begin
        addr_valid_q <= 1'b0;
      end
      if (addr_move) begin
        wr_req_valid <= 1'b1;
      end else if (wr_req_ready) begin
        wr_req_valid <= 1'b0;
      end
      if (wr_req_valid && wr_req_ready) begin
        beat_pending_q <= 1'b0;
        wr_data_valid  <= 1'b1;
      end else if (wr_data_ready) begin
        wr_data_valid <= 1'b0;
      end
      if (addr_move) begin
        beat_pending_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_valid) begin
      {addr_carry_q, addr_low_q} <= 33'(cpl_base[31:0]) + 33'({issue_q, RecordShift'(0)});
      addr_high_base_q <= cpl_base[63:32];
      addr_job_q <= take_job;
      addr_record_q <= take_record;
      addr_record_q.phase <= issue_phase_q;
    end
    if (addr_move) begin
      wr_req.addr <= {addr_high_base_q + 32'(addr_carry_q), addr_low_q};
      wr_req.len <= LenBits'(RecordBytes);
      wr_req.job <= addr_job_q;
      beat_record_q <= addr_record_q;
    end
    if (wr_req_valid && wr_req_ready) begin
      wr_data.data <= DATA_BITS'(beat_record_q);
      wr_data.last <= 1'b1;
    end
  end

  // responses
  assign wr_rsp_ready = 1'b1;
  assign response = wr_rsp_valid;
  assign retire_valid = response;
  assign retire_job = out_job_q[out_head_q];
  assign retire_err = wr_rsp.err;
  assign unused_rsp_job = ^wr_rsp.job;
  assign cpl_head = head_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid && !wr_req_ready |=>
      wr_req_valid && $stable(
      wr_req
  ))
  else $error("kl_jobq_cpl: completion write request dropped before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) wr_data_valid && !wr_data_ready |=>
      wr_data_valid && $stable(
      wr_data
  ))
  else $error("kl_jobq_cpl: completion beat dropped before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> take_ready)
  else $error("kl_jobq_cpl: record taken while the ring cannot take it");

  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> event_ready)
  else $error("kl_jobq_cpl: record taken while the histogram unit cannot take an event");

  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> cpl_enable)
  else $error("kl_jobq_cpl: record taken while the completion ring is disabled");

  assert property (@(posedge clk) disable iff (!rst_n) wr_rsp_valid |-> writes_q != '0)
  else $error("kl_jobq_cpl: write response with no write out");

  assert property (@(posedge clk) disable iff (!rst_n) wr_rsp_valid |-> wr_rsp.job == retire_job)
  else $error("kl_jobq_cpl: write response out of order");

  assert property (@(posedge clk) disable iff (!rst_n) writes_q <= WriteBits'(MaxWrites))
  else $error("kl_jobq_cpl: more record writes out than allowed");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
