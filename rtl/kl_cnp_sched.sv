// Timing of the check-node processors. The reservation table accepts a row only when
// every unit is free at the row's fixed times, so the sequencers here never wait: each
// takes up a row when its store reaches the unit's start age, walks the unit through
// the row's operations and issues one command word per cycle, a cycle ahead, to all lanes.
// T-EMS rows only pass through here on their way to the engine, and their outputs take the
// shared port at fixed times too.
module kl_cnp_sched
  import kl_pkg::*;
  import kl_cnp_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter int unsigned Lead = 32
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              rsv_valid,
    input  logic           [     RW_BITS-1:0] rsv_dc,
    input  kl_cnp_kind_t                      rsv_kind,
    output logic                              rsv_ready,
    input  logic           [(1<<RW_BITS)-1:0] tems_fits,
    output logic                              tems_accept,
    input  kl_lane_ctl_t                      in_ctl,
    input  kl_cost_t                          in_offset,
    output kl_cnp_in_cmd_t                    in_cmd,
    output kl_cnp_cmd_t                       cmd,
    output kl_lane_ctl_t                      out_ctl,
    output kl_cnp_kind_t                      out_sel
);

  localparam int unsigned Ecn = Cfg.ecn_cycles;
  localparam int unsigned MinDc = Cfg.min_row_weight;
  localparam int unsigned MaxDc = Cfg.ems_max_row_weight;
  localparam int unsigned TemsMaxDc = Cfg.max_row_weight;
  localparam int unsigned DcValues = 1 << RW_BITS;
  localparam int unsigned PhaseBits = $clog2(Ecn);
  localparam int unsigned CountBits = $clog2(Ecn + 2);
  localparam int unsigned TimeBits = kl_cnp_time_bits(MinDc, MaxDc, Lead);
  localparam int unsigned PortBits = kl_cnp_port_bits(MinDc, MaxDc, TemsMaxDc, Lead);

  // Rows between their accept and the end of their input, and T-EMS rows between their
  // accept and their first output
  localparam int unsigned InRows = 4;
  localparam int unsigned InRowBits = $clog2(InRows);
  localparam int unsigned TemsRows = 8;
  localparam int unsigned TemsRowBits = $clog2(TemsRows);
  localparam int unsigned ClockBits = $clog2(Lead + kl_tems_out_start(TemsMaxDc, 0) + 1);

  typedef logic [TimeBits-1:0] time_t;
  typedef time_t time_by_dc_t[DcValues];
  typedef time_t time_by_edge_t[DcValues*DcValues];
  typedef logic [DcValues-1:0] flag_by_dc_t;
  typedef logic [DcValues-1:0] flags_by_dc_t[DcValues];
  typedef logic [ClockBits-1:0] clock_t;
  typedef clock_t clock_by_dc_t[DcValues];

  /* verilator coverage_off */  // constant functions, evaluated at elaboration only
  function automatic int unsigned merge_begin(int unsigned dc);
    return kl_cnp_merge_begin(Ecn, dc);
  endfunction

  function automatic int unsigned fwd_ready(int unsigned k);
    return kl_cnp_fwd_ready(Ecn, k);
  endfunction

  // Cycles from the first output's load to the second
  function automatic time_by_dc_t out_first_step_table();
    time_by_dc_t table_step;
    for (int unsigned dc = 0; dc < DcValues; dc++) begin
      table_step[dc] = '0;
      if (dc >= MinDc && dc <= MaxDc) begin
        table_step[dc] = time_t'(kl_cnp_out_start(dc, dc - 2) - kl_cnp_out_start(dc, dc - 1));
      end
    end
    return table_step;
  endfunction

  // The forward unit's last result leaves straight from its result register, which the
  // next row's first forward operation overwrites. Returns 0 if that can come first.
  function automatic logic fwd_output_held();
    logic held;
    held = 1'b1;
    for (int unsigned dc = MinDc; dc <= MaxDc; dc++) begin
      held = held && kl_cnp_out_start(dc, dc - 1) < MSG_LEN * dc + fwd_ready(1);
    end
    return held;
  endfunction

  // Cycles from one output's load to the next
  function automatic time_by_edge_t out_step_table();
    time_by_edge_t table_step;
    for (int unsigned dc = 0; dc < DcValues; dc++) begin
      for (int unsigned k = 0; k < DcValues; k++) begin
        table_step[dc*DcValues+k] = '0;
        if (dc >= MinDc && dc <= MaxDc && k >= 1 && k < dc) begin
          table_step[dc*DcValues+k] =
              time_t'(kl_cnp_out_start(dc, k - 1) - kl_cnp_out_start(dc, k));
        end
      end
    end
    return table_step;
  endfunction

  // Merge results that wait for the output port in the output buffer, the rest leave
  // straight from the merge unit's result register
  function automatic flags_by_dc_t buffered_table();
    flags_by_dc_t table_flags;
    logic [DcValues-1:0] flags;
    for (int unsigned dc = 0; dc < DcValues; dc++) begin
      flags = '0;
      if (dc >= MinDc && dc <= MaxDc) begin
        flags[0] = 1'b1;
        for (int unsigned k = 1; k + 1 < dc; k++) begin
          flags[k] = kl_cnp_out_start(dc, k) >= merge_begin(dc) + Ecn * (dc - 1 - k) + 2;
        end
      end
      table_flags[dc] = flags;
    end
    return table_flags;
  endfunction

  // The first merge takes f_(dc-3) from the forward result register when it was
  // written to the merge RAM too late to be read, and m_(dc-1) from the input when
  // it starts with the backward chain
  function automatic flag_by_dc_t merge_flag_table(logic from_input);
    flag_by_dc_t table_flags;
    table_flags = '0;
    for (int unsigned dc = MinDc; dc <= MaxDc; dc++) begin
      if (from_input) table_flags[dc] = merge_begin(dc) == MSG_LEN * dc;
      else table_flags[dc] = merge_begin(dc) < fwd_ready(dc - 3) + 2;
    end
    return table_flags;
  endfunction

  // Cycles from a T-EMS row's accept to the cycle in which its first output is loaded
  function automatic clock_by_dc_t tems_go_table();
    clock_by_dc_t table_go;
    for (int unsigned dc = 0; dc < DcValues; dc++) begin
      table_go[dc] = '0;
      if (dc >= MinDc && dc <= TemsMaxDc)
        table_go[dc] = clock_t'(Lead + kl_tems_out_start(dc, 0) - 2);
    end
    return table_go;
  endfunction

  /* verilator coverage_on */

  localparam clock_by_dc_t TemsGo = tems_go_table();
  localparam time_by_dc_t OutFirstStep = out_first_step_table();
  localparam time_by_edge_t OutStep = out_step_table();
  localparam flags_by_dc_t Buffered = buffered_table();
  localparam flag_by_dc_t MergeUFwd = merge_flag_table(1'b0);
  localparam flag_by_dc_t MergeVIn = merge_flag_table(1'b1);

  if (MinDc < 3 || MaxDc > EMS_MAX_RW || MaxDc > TemsMaxDc || TemsMaxDc > MAX_RW ||
      TemsMaxDc >= DcValues) begin : g_weight_check
    $error("kl_cnp_sched: row weights must lie in 3 to EMS_MAX_RW for EMS and MAX_RW for T-EMS");
  end

  if (Lead / (MSG_LEN * MinDc) + 2 > InRows) begin : g_in_rows_check
    $error("kl_cnp_sched: more rows can wait for the input port than the kind queue holds");
  end

  if (!fwd_output_held()) begin : g_fwd_hold_check
    $error("kl_cnp_sched: a row's first output leaves after the forward result is overwritten");
  end

  if (Lead < 1) begin : g_lead_check
    $error("kl_cnp_sched: a row's first input beat must come after its reservation");
  end

  typedef logic [STORE_BITS-1:0] store_t;

  typedef struct packed {
    logic                 active;
    store_t               store;
    logic [RW_BITS-1:0]   dc;
    kl_cost_t             offset;
    logic [RW_BITS-1:0]   edge_idx;
    logic [PhaseBits-1:0] phase;
  } unit_seq_t;

  typedef struct packed {
    logic                     active;
    store_t                   store;
    logic [RW_BITS-1:0]       dc;
    logic [PASS_TAG_BITS-1:0] tag;
    logic [RW_BITS-1:0]       edge_idx;
    time_t                    wait_count;
  } out_seq_t;

  typedef struct packed {
    logic [CountBits-1:0] count;
    store_t               store;
    logic [RW_BITS-1:0]   edge_idx;
  } write_back_t;

  function automatic store_t store_after(store_t store);
    return store == store_t'(ROW_STORES - 1) ? '0 : store + 1'b1;
  endfunction

  function automatic logic unit_done(logic active, logic [PhaseBits-1:0] phase,
                                     logic [RW_BITS-1:0] edge_idx, logic [RW_BITS-1:0] dc,
                                     logic ascending);
    logic last_edge;
    last_edge = ascending ? edge_idx == dc - RW_BITS'(2) : edge_idx == RW_BITS'(1);
    return active && phase == PhaseBits'(Ecn - 1) && last_edge;
  endfunction

  function automatic unit_seq_t unit_step(unit_seq_t seq, logic ascending);
    unit_seq_t next;
    next = seq;
    if (seq.active) begin
      if (seq.phase == PhaseBits'(Ecn - 1)) begin
        next.phase = '0;
        if (unit_done(seq.active, seq.phase, seq.edge_idx, seq.dc, ascending)) next.active = 1'b0;
        else if (ascending) next.edge_idx = seq.edge_idx + 1'b1;
        else next.edge_idx = seq.edge_idx - 1'b1;
      end else begin
        next.phase = seq.phase + 1'b1;
      end
    end
    return next;
  endfunction

  function automatic write_back_t write_back_step(write_back_t wb);
    write_back_t next;
    next = wb;
    if (wb.count != '0) next.count = wb.count - 1'b1;
    return next;
  endfunction

  // Row stores
  logic [STORE_SLOTS-1:0] store_valid;
  logic [STORE_SLOTS-1:0][RW_BITS-1:0] store_dc;
  time_t [STORE_SLOTS-1:0] store_age;
  logic [STORE_SLOTS-1:0][PASS_TAG_BITS-1:0] store_tag_q;
  kl_cost_t [STORE_SLOTS-1:0] store_offset_q;
  store_t in_ptr_q;

  // Ages at which each unit takes up a store's row
  logic [STORE_SLOTS-1:0] fwd_hit;
  logic [STORE_SLOTS-1:0] bwd_hit;
  logic [STORE_SLOTS-1:0] merge_hit;
  logic [STORE_SLOTS-1:0] out_hit;

  // Sequencers
  unit_seq_t fwd_q;
  unit_seq_t bwd_q;
  unit_seq_t merge_q;
  out_seq_t out_q;
  store_t fwd_ptr_q;
  store_t bwd_ptr_q;
  store_t merge_ptr_q;
  store_t out_ptr_q;
  store_t fwd_target;
  store_t bwd_target;
  store_t merge_target;
  logic fwd_done;
  logic bwd_done;
  logic merge_done;
  logic fwd_go;
  logic bwd_go;
  logic merge_go;
  logic out_go;
  logic out_next;
  logic merge_first_op;

  // Write-backs and output buffer
  write_back_t fwd_wb_q;
  write_back_t bwd_wb_q;
  write_back_t merge_wb_q;
  logic [OUT_BUF_DEPTH-1:0] buf_busy_q;
  logic [STORE_SLOTS-1:0][DcValues-1:0][OUT_BUF_BITS-1:0] buf_entry_q;
  logic [OUT_BUF_DEPTH-1:0] buf_free;
  logic buf_release;
  logic [OUT_BUF_BITS-1:0] merge_entry;
  logic [OUT_BUF_BITS-1:0] bwd_entry;
  logic merge_entry_ok;
  logic bwd_entry_ok;

  kl_lane_ctl_t beat_q;
  kl_lane_ctl_t out_ctl_q;
  kl_cnp_kind_t beat_sel_q;
  kl_cnp_kind_t out_sel_q;

  // Kinds of the rows that hold or wait for the input port, in accept order
  logic accept;
  kl_cnp_kind_t [InRows-1:0] in_kind_q;
  logic [InRowBits:0] in_rows_q;
  kl_cnp_kind_t in_kind;
  logic in_row_end;

  // T-EMS rows from their accept to their first output, with the cycle of that output's
  // load on a free-running clock
  clock_t clock_q;
  logic [TemsRows-1:0][RW_BITS-1:0] tems_dc_q;
  clock_t [TemsRows-1:0] tems_due_q;
  logic [TemsRows-1:0][PASS_TAG_BITS-1:0] tems_tag_q;
  logic [TemsRowBits-1:0] tems_wr_ptr_q;
  logic [TemsRowBits-1:0] tems_in_ptr_q;
  logic [TemsRowBits-1:0] tems_rd_ptr_q;
  logic [TemsRowBits:0] tems_rows_q;
  logic tems_room;
  logic tems_go;
  logic tems_in_first;
  logic tems_beat_next;

  // Input side
  store_t in_store;
  logic [RW_BITS-1:0] in_dc;
  logic in_first;
  logic in_before_last;
  logic in_last;
  kl_cnp_in_cmd_t in_cmd_q;

  kl_cnp_cmd_t cmd_next;

  kl_cnp_rsv #(
      .Cfg     (Cfg),
      .Lead    (Lead),
      .TimeBits(TimeBits),
      .PortBits(PortBits)
  ) u_rsv (
      .clk        (clk),
      .rst_n      (rst_n),
      .rsv_valid  (rsv_valid),
      .rsv_dc     (rsv_dc),
      .rsv_kind   (rsv_kind),
      .rsv_ready  (rsv_ready),
      .tems_fits  (tems_fits),
      .tems_room  (tems_room),
      .out_go     (out_go),
      .out_ptr    (out_ptr_q),
      .store_valid(store_valid),
      .store_dc   (store_dc),
      .store_age  (store_age),
      .fwd_hit    (fwd_hit),
      .bwd_hit    (bwd_hit),
      .merge_hit  (merge_hit),
      .out_hit    (out_hit)
  );

  assign accept = rsv_valid && rsv_ready;
  assign tems_accept = accept && rsv_kind == KL_CNP_TEMS;

  // Rows take the input port in accept order. An empty queue reads as EMS.
  assign in_kind = in_kind_q[0];
  assign in_row_end = in_ctl.valid && in_ctl.beat == BEAT_BITS'(MSG_LEN - 1) &&
      in_ctl.edge_idx == in_ctl.dc - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_kind_q <= '0;
      in_rows_q <= '0;
    end else begin
      kl_cnp_kind_t [InRows-1:0] kinds;
      logic [InRowBits:0] rows;
      kinds = in_kind_q;
      rows  = in_rows_q;
      if (in_row_end && rows != '0) begin
        kinds = {KL_CNP_EMS, kinds[InRows-1:1]};
        rows  = rows - 1'b1;
      end
      if (accept && rows < (InRowBits + 1)'(InRows)) begin
        kinds[rows[InRowBits-1:0]] = rsv_kind;
        rows = rows + 1'b1;
      end
      in_kind_q <= kinds;
      in_rows_q <= rows;
    end
  end

  // Input. The RAM writes of a message take place on its last beat, and their
  // controls are decoded from the beat before it and registered. A T-EMS row's beats
  // write nothing here.
  assign in_store = in_ptr_q;
  assign in_dc = store_dc[in_store];
  assign in_first = in_ctl.valid && in_ctl.beat == '0 && in_ctl.edge_idx == '0 &&
      in_kind == KL_CNP_EMS;
  assign in_before_last = in_ctl.valid && in_ctl.beat == BEAT_BITS'(MSG_LEN - 2) &&
      in_kind == KL_CNP_EMS;
  assign in_last = in_ctl.valid && in_ctl.beat == BEAT_BITS'(MSG_LEN - 1) && in_kind == KL_CNP_EMS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_cmd_q <= '0;
    end else begin
      in_cmd_q.fifo_push <= in_before_last && (in_ctl.edge_idx == '0 ||
          (in_ctl.edge_idx >= 2 && in_ctl.edge_idx + RW_BITS'(2) <= in_dc));
      in_cmd_q.bwd_wr <= in_before_last && in_ctl.edge_idx != '0 &&
          in_ctl.edge_idx + RW_BITS'(2) <= in_dc;
      in_cmd_q.bwd_wr_addr <= kl_bwd_addr(in_store, in_ctl.edge_idx - 1'b1);
      in_cmd_q.merge_wr <= in_before_last && in_ctl.edge_idx == '0;
      in_cmd_q.merge_wr_addr <= kl_merge_addr(in_store, '0);
      in_cmd_q.tail <= in_before_last && in_ctl.edge_idx == in_dc - 1'b1;
    end
  end

  assign in_cmd = in_cmd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ptr_q       <= '0;
      store_tag_q    <= '0;
      store_offset_q <= '0;
    end else begin
      if (in_first) begin
        store_tag_q[in_store]    <= in_ctl.tag;
        store_offset_q[in_store] <= in_offset;
      end
      if (in_last && in_ctl.edge_idx == in_dc - 1'b1) in_ptr_q <= store_after(in_ptr_q);
    end
  end

  // T-EMS rows: the tag is taken on the first input beat, and the row leaves the queue
  // when its first output is loaded
  assign tems_room = tems_rows_q < (TemsRowBits + 1)'(TemsRows);
  assign tems_in_first = in_ctl.valid && in_ctl.beat == '0 && in_ctl.edge_idx == '0 &&
      in_kind == KL_CNP_TEMS;
  assign tems_go = tems_rows_q != '0 && clock_q == tems_due_q[tems_rd_ptr_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clock_q       <= '0;
      tems_dc_q     <= '0;
      tems_due_q    <= '0;
      tems_tag_q    <= '0;
      tems_wr_ptr_q <= '0;
      tems_in_ptr_q <= '0;
      tems_rd_ptr_q <= '0;
      tems_rows_q   <= '0;
    end else begin
      clock_q <= clock_q + 1'b1;
      if (tems_accept) begin
        tems_dc_q[tems_wr_ptr_q]  <= rsv_dc;
        tems_due_q[tems_wr_ptr_q] <= clock_q + TemsGo[rsv_dc];
        tems_wr_ptr_q             <= tems_wr_ptr_q + 1'b1;
      end
      if (tems_in_first) tems_tag_q[tems_in_ptr_q] <= in_ctl.tag;
      if (in_row_end && in_kind == KL_CNP_TEMS) tems_in_ptr_q <= tems_in_ptr_q + 1'b1;
      if (tems_go) tems_rd_ptr_q <= tems_rd_ptr_q + 1'b1;
      tems_rows_q <= tems_rows_q + (TemsRowBits + 1)'(tems_accept) - (TemsRowBits + 1)'(tems_go);
    end
  end

  // ECN sequencers: phase 0 is the read cycle, phase 1 the load cycle of an operation
  assign fwd_done = unit_done(fwd_q.active, fwd_q.phase, fwd_q.edge_idx, fwd_q.dc, 1'b1);
  assign bwd_done = unit_done(bwd_q.active, bwd_q.phase, bwd_q.edge_idx, bwd_q.dc, 1'b0);
  assign merge_done = unit_done(merge_q.active, merge_q.phase, merge_q.edge_idx, merge_q.dc, 1'b0);
  assign fwd_target = fwd_done ? store_after(fwd_ptr_q) : fwd_ptr_q;
  assign bwd_target = bwd_done ? store_after(bwd_ptr_q) : bwd_ptr_q;
  assign merge_target = merge_done ? store_after(merge_ptr_q) : merge_ptr_q;
  assign fwd_go = (!fwd_q.active || fwd_done) && store_valid[fwd_target] && fwd_hit[fwd_target];
  assign bwd_go = (!bwd_q.active || bwd_done) && store_valid[bwd_target] && bwd_hit[bwd_target];
  assign merge_go = (!merge_q.active || merge_done) && store_valid[merge_target] &&
      merge_hit[merge_target];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_q       <= '0;
      bwd_q       <= '0;
      merge_q     <= '0;
      fwd_ptr_q   <= '0;
      bwd_ptr_q   <= '0;
      merge_ptr_q <= '0;
    end else begin
      fwd_ptr_q   <= fwd_target;
      bwd_ptr_q   <= bwd_target;
      merge_ptr_q <= merge_target;

      if (fwd_go) begin
        fwd_q <= '{
            active: 1'b1,
            store: fwd_target,
            dc: store_dc[fwd_target],
            offset: store_offset_q[fwd_target],
            edge_idx: RW_BITS'(1),
            phase: '0
        };
      end else begin
        fwd_q <= unit_step(fwd_q, 1'b1);
      end

      if (bwd_go) begin
        bwd_q <= '{
            active: 1'b1,
            store: bwd_target,
            dc: store_dc[bwd_target],
            offset: store_offset_q[bwd_target],
            edge_idx: store_dc[bwd_target] - RW_BITS'(2),
            phase: '0
        };
      end else begin
        bwd_q <= unit_step(bwd_q, 1'b0);
      end

      if (merge_go) begin
        merge_q <= '{
            active: 1'b1,
            store: merge_target,
            dc: store_dc[merge_target],
            offset: store_offset_q[merge_target],
            edge_idx: store_dc[merge_target] - RW_BITS'(2),
            phase: '0
        };
      end else begin
        merge_q <= unit_step(merge_q, 1'b0);
      end
    end
  end

  // output sequencer
  assign out_go   = !out_q.active && store_valid[out_ptr_q] && out_hit[out_ptr_q];
  assign out_next = out_q.active && out_q.wait_count == time_t'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q     <= '0;
      out_ptr_q <= '0;
    end else if (out_go) begin
      out_q <= '{
          active: 1'b1,
          store: out_ptr_q,
          dc: store_dc[out_ptr_q],
          tag: store_tag_q[out_ptr_q],
          edge_idx: store_dc[out_ptr_q] - RW_BITS'(2),
          wait_count: OutFirstStep[store_dc[out_ptr_q]]
      };
    end else if (out_next) begin
      if (out_q.edge_idx == '0) begin
        out_q.active <= 1'b0;
        out_ptr_q <= store_after(out_ptr_q);
      end else begin
        out_q.edge_idx   <= out_q.edge_idx - 1'b1;
        out_q.wait_count <= OutStep[{out_q.dc, out_q.edge_idx}];
      end
    end else if (out_q.active) begin
      out_q.wait_count <= out_q.wait_count - 1'b1;
    end
  end

  // output buffer entries: a released entry can be refilled in the same cycle
  assign buf_release = out_next && (out_q.edge_idx == '0 || Buffered[out_q.dc][out_q.edge_idx]);
  assign merge_first_op = merge_q.edge_idx == merge_q.dc - RW_BITS'(2);

  always_comb begin
    logic [OUT_BUF_DEPTH-1:0] left;
    buf_free = ~buf_busy_q;
    if (buf_release) buf_free[buf_entry_q[out_q.store][out_q.edge_idx]] = 1'b1;
    merge_entry = '0;
    merge_entry_ok = 1'b0;
    for (int entry = OUT_BUF_DEPTH - 1; entry >= 0; entry--) begin
      if (buf_free[entry]) begin
        merge_entry = OUT_BUF_BITS'(entry);
        merge_entry_ok = 1'b1;
      end
    end
    left = buf_free;
    if (merge_wb_q.count == CountBits'(1)) left[merge_entry] = 1'b0;
    bwd_entry = '0;
    bwd_entry_ok = 1'b0;
    for (int entry = OUT_BUF_DEPTH - 1; entry >= 0; entry--) begin
      if (left[entry]) begin
        bwd_entry = OUT_BUF_BITS'(entry);
        bwd_entry_ok = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_wb_q    <= '0;
      bwd_wb_q    <= '0;
      merge_wb_q  <= '0;
      buf_busy_q  <= '0;
      buf_entry_q <= '0;
    end else begin
      fwd_wb_q   <= write_back_step(fwd_wb_q);
      bwd_wb_q   <= write_back_step(bwd_wb_q);
      merge_wb_q <= write_back_step(merge_wb_q);
      if (cmd_next.fwd_start && fwd_q.edge_idx + RW_BITS'(3) <= fwd_q.dc) begin
        fwd_wb_q <= '{count: CountBits'(Ecn), store: fwd_q.store, edge_idx: fwd_q.edge_idx};
      end
      if (cmd_next.bwd_start && bwd_q.edge_idx == RW_BITS'(1)) begin
        bwd_wb_q <= '{
            count: CountBits'(Ecn) + CountBits'(MergeVIn[bwd_q.dc]),
            store: bwd_q.store,
            edge_idx: '0
        };
      end
      if (cmd_next.merge_start && Buffered[merge_q.dc][merge_q.edge_idx]) begin
        merge_wb_q <= '{
            count: CountBits'(Ecn),
            store: merge_q.store,
            edge_idx: merge_q.edge_idx
        };
      end

      if (buf_release) buf_busy_q[buf_entry_q[out_q.store][out_q.edge_idx]] <= 1'b0;
      if (cmd_next.buf_wr_merge) begin
        buf_busy_q[merge_entry] <= 1'b1;
        buf_entry_q[merge_wb_q.store][merge_wb_q.edge_idx] <= merge_entry;
      end
      if (cmd_next.buf_wr_bwd) begin
        buf_busy_q[bwd_entry] <= 1'b1;
        buf_entry_q[bwd_wb_q.store][0] <= bwd_entry;
      end
    end
  end

  // commands for the next cycle
  always_comb begin
    cmd_next = '0;

    cmd_next.fwd_start = fwd_q.active && fwd_q.phase == PhaseBits'(1);
    cmd_next.fwd_first = fwd_q.edge_idx == RW_BITS'(1);
    cmd_next.fwd_offset = fwd_q.offset;

    cmd_next.bwd_rd = bwd_q.active && bwd_q.phase == '0;
    cmd_next.bwd_rd_addr = kl_bwd_addr(bwd_q.store, bwd_q.edge_idx - 1'b1);
    cmd_next.bwd_start = bwd_q.active && bwd_q.phase == PhaseBits'(1);
    cmd_next.bwd_first = bwd_q.edge_idx == bwd_q.dc - RW_BITS'(2);
    cmd_next.bwd_offset = bwd_q.offset;

    cmd_next.merge_rd = merge_q.active && merge_q.phase == '0 &&
        !(merge_first_op && MergeUFwd[merge_q.dc]);
    cmd_next.merge_rd_addr = kl_merge_addr(merge_q.store, merge_q.edge_idx - 1'b1);
    cmd_next.merge_start = merge_q.active && merge_q.phase == PhaseBits'(1);
    cmd_next.merge_u_fwd = merge_first_op && MergeUFwd[merge_q.dc];
    if (!merge_first_op) cmd_next.merge_v = MERGE_V_BWD;
    else if (MergeVIn[merge_q.dc]) cmd_next.merge_v = MERGE_V_IN;
    else cmd_next.merge_v = MERGE_V_TAIL;
    cmd_next.merge_offset = merge_q.offset;

    cmd_next.merge_wr = fwd_wb_q.count == CountBits'(1);
    cmd_next.merge_wr_addr = kl_merge_addr(fwd_wb_q.store, fwd_wb_q.edge_idx);
    cmd_next.buf_wr_merge = merge_wb_q.count == CountBits'(1);
    cmd_next.buf_merge_entry = merge_entry;
    cmd_next.buf_wr_bwd = bwd_wb_q.count == CountBits'(1);
    cmd_next.buf_bwd_entry = bwd_entry;

    cmd_next.out_load = out_go || out_next;
    if (out_go) cmd_next.out_src = OUT_FWD;
    else if (buf_release) cmd_next.out_src = OUT_BUF;
    else cmd_next.out_src = OUT_MERGE;
    cmd_next.out_entry = buf_entry_q[out_q.store][out_q.edge_idx];
  end

  assign cmd = cmd_next;

  // Output control: beat_q describes the cycle after next, out_ctl_q the next one. A T-EMS
  // row's edges follow each other in ascending order without a gap.
  assign tems_beat_next = beat_q.valid && beat_sel_q == KL_CNP_TEMS &&
      beat_q.beat == BEAT_BITS'(MSG_LEN - 1) && beat_q.edge_idx != beat_q.dc - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q     <= '0;
      out_ctl_q  <= '0;
      beat_sel_q <= KL_CNP_EMS;
      out_sel_q  <= KL_CNP_EMS;
    end else begin
      out_ctl_q <= beat_q;
      out_sel_q <= beat_sel_q;
      if (out_go || out_next) beat_sel_q <= KL_CNP_EMS;
      else if (tems_go) beat_sel_q <= KL_CNP_TEMS;
      if (out_go) begin
        beat_q <= '{
            valid: 1'b1,
            beat: '0,
            edge_idx: store_dc[out_ptr_q] - 1'b1,
            dc: store_dc[out_ptr_q],
            tag: store_tag_q[out_ptr_q]
        };
      end else if (out_next) begin
        beat_q <= '{
            valid: 1'b1,
            beat: '0,
            edge_idx: out_q.edge_idx,
            dc: out_q.dc,
            tag: out_q.tag
        };
      end else if (tems_go) begin
        beat_q <= '{
            valid: 1'b1,
            beat: '0,
            edge_idx: '0,
            dc: tems_dc_q[tems_rd_ptr_q],
            tag: tems_tag_q[tems_rd_ptr_q]
        };
      end else if (tems_beat_next) begin
        beat_q.beat     <= '0;
        beat_q.edge_idx <= beat_q.edge_idx + 1'b1;
      end else if (beat_q.valid && beat_q.beat == BEAT_BITS'(MSG_LEN - 1)) begin
        beat_q <= '0;
      end else if (beat_q.valid) begin
        beat_q.beat <= beat_q.beat + 1'b1;
      end
    end
  end

  assign out_ctl = out_ctl_q;
  assign out_sel = out_sel_q;

`ifndef SYNTHESIS
  logic [RW_BITS-1:0] in_edge_q;

  always_ff @(posedge clk) begin
    in_edge_q <= in_ctl.edge_idx;
  end

  // clock of the first input beat of the T-EMS row on the input
  clock_t tems_in_start;
  assign tems_in_start = tems_due_q[tems_in_ptr_q] - TemsGo[tems_dc_q[tems_in_ptr_q]] +
      clock_t'(Lead);

  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  // The checks skip time zero, where a random start state can show a clock edge before the
  // testbench has lowered rst_n.

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    in_ctl.valid && in_kind == KL_CNP_EMS |-> in_rows_q != '0 && store_valid[in_store] &&
      in_ctl.dc == in_dc && in_ctl.edge_idx < in_dc &&
      store_age[in_store] == time_t'(Lead + 1) + time_t'({in_ctl.edge_idx, in_ctl.beat}))
  else $error("kl_cnp_sched: input beat outside a reserved EMS row's input slot");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    in_ctl.valid && in_kind == KL_CNP_TEMS |->
      {1'b0, tems_in_ptr_q - tems_rd_ptr_q} < tems_rows_q &&
      in_ctl.dc == tems_dc_q[tems_in_ptr_q] && in_ctl.edge_idx < in_ctl.dc &&
      clock_q == tems_in_start + clock_t'({in_ctl.edge_idx, in_ctl.beat}))
  else $error("kl_cnp_sched: input beat outside a reserved T-EMS row's input slot");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    store_valid[in_store] && store_age[in_store] > time_t'(Lead) &&
      store_age[in_store] <= time_t'(Lead) + time_t'({in_dc, BEAT_BITS'(0)}) |-> in_ctl.valid)
  else $error("kl_cnp_sched: input beat of a reserved row missing");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    in_kind == KL_CNP_TEMS && in_rows_q != '0 && clock_q - tems_in_start <
      clock_t'({tems_dc_q[tems_in_ptr_q], BEAT_BITS'(0)}) |-> in_ctl.valid)
  else $error("kl_cnp_sched: input beat of a reserved T-EMS row missing");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    !(accept && in_rows_q == (InRowBits + 1)'(InRows)) &&
      !(tems_accept && tems_rows_q == (TemsRowBits + 1)'(TemsRows)))
  else $error("kl_cnp_sched: row queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    cmd_next.out_load |-> !beat_q.valid || (beat_q.beat == BEAT_BITS'(MSG_LEN - 1) &&
      !tems_beat_next))
  else $error("kl_cnp_sched: output port collision");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    tems_go |-> !cmd_next.out_load && (!beat_q.valid || (beat_q.beat == BEAT_BITS'(MSG_LEN - 1) &&
      !tems_beat_next)))
  else $error("kl_cnp_sched: output port claimed by both kinds");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    tems_rows_q != '0 |-> tems_due_q[tems_rd_ptr_q] - clock_q <= TemsGo[TemsMaxDc])
  else $error("kl_cnp_sched: T-EMS row passed its output time");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    in_cmd_q.fifo_push || in_cmd_q.bwd_wr || in_cmd_q.merge_wr || in_cmd_q.tail |->
      in_last && in_ctl.edge_idx == in_edge_q)
  else $error("kl_cnp_sched: input message cut short before its last beat");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    (!cmd_next.buf_wr_merge || merge_entry_ok) && (!cmd_next.buf_wr_bwd || bwd_entry_ok))
  else $error("kl_cnp_sched: output buffer overflow");

  // Every unit must be free and next in line when a row reaches its fixed start
  for (genvar store = 0; store < ROW_STORES; store++) begin : g_store_checks
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      store_valid[store] && fwd_hit[store] |-> fwd_go && fwd_target == store)
    else $error("kl_cnp_sched: forward unit not free at row start");

    assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      store_valid[store] && bwd_hit[store] |-> bwd_go && bwd_target == store)
    else $error("kl_cnp_sched: backward unit not free at row start");

    assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      store_valid[store] && merge_hit[store] |-> merge_go && merge_target == store)
    else $error("kl_cnp_sched: merge unit not free at row start");

    assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      store_valid[store] && out_hit[store] |-> out_go && out_ptr_q == store)
    else $error("kl_cnp_sched: output port not free at row start");
  end

  // T-EMS output times
  for (genvar dc = MinDc; dc <= TemsMaxDc; dc++) begin : g_tems_out_checks
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      tems_accept && rsv_dc == RW_BITS'(dc) |-> ##(Lead + kl_tems_out_start(
        dc, 0
    )) out_ctl.valid && out_sel == KL_CNP_TEMS && out_ctl.dc == RW_BITS'(dc) &&
        out_ctl.edge_idx == '0 && out_ctl.beat == '0)
    else $error("kl_cnp_sched: first output of a T-EMS row of weight %0d off its time", dc);
  end

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    out_ctl.valid && out_sel == KL_CNP_TEMS &&
      !(out_ctl.beat == BEAT_BITS'(MSG_LEN - 1) && out_ctl.edge_idx == out_ctl.dc - 1'b1) |=>
      out_ctl.valid && out_sel == KL_CNP_TEMS && out_ctl.dc == $past(
      out_ctl.dc
  ) && {out_ctl.edge_idx, out_ctl.beat} == $past(
      {out_ctl.edge_idx, out_ctl.beat}
  ) + 1'b1)
  else $error("kl_cnp_sched: T-EMS output beat out of sequence");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
