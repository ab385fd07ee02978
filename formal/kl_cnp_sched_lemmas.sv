// Invariants of the check-node scheduler's output path, proved together with its output checks
module kl_cnp_sched_lemmas
  import kl_pkg::*;
  import kl_cnp_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter int unsigned Lead = 32
) (
    input logic clk,
    input logic rst_n
);

  localparam int unsigned MinDc = Cfg.min_row_weight;
  localparam int unsigned MaxDc = Cfg.ems_max_row_weight;
  localparam int unsigned DcValues = 1 << RW_BITS;
  localparam int unsigned TimeBits = kl_cnp_time_bits(MinDc, MaxDc, Lead);
  localparam int unsigned PortBits = kl_cnp_port_bits(MinDc, MaxDc, Cfg.max_row_weight, Lead);

  typedef logic [TimeBits-1:0] time_t;
  typedef time_t time_by_dc_t[DcValues];
  typedef logic [STORE_BITS-1:0] store_t;

  // Store ages, which are 2 in the cycle after the accept, at which the row's first
  // output is loaded and at which its last output beat has left
  function automatic time_by_dc_t age_table(logic last);
    time_by_dc_t ages;
    for (int unsigned dc = 0; dc < DcValues; dc++) begin
      ages[dc] = '0;
      if (dc >= MinDc && dc <= MaxDc) begin
        ages[dc] = time_t'(kl_cnp_out_start(dc, dc - 1) - 1 + Lead);
        if (last) ages[dc] = ages[dc] + time_t'(MSG_LEN * dc);
      end
    end
    return ages;
  endfunction

  localparam time_by_dc_t GoAge = age_table(1'b0);
  localparam time_by_dc_t EndAge = age_table(1'b1);

  // Ages in the property module, which counts 1 in the cycle after the accept, at which
  // the beat 0 of the last edge is seen
  function automatic time_by_dc_t last_seen_table();
    time_by_dc_t ages;
    for (int unsigned dc = 0; dc < DcValues; dc++) begin
      ages[dc] = '0;
      if (dc >= MinDc && dc <= MaxDc) ages[dc] = time_t'(Lead + kl_cnp_out_start(dc, 0));
    end
    return ages;
  endfunction

  localparam time_by_dc_t LastSeen = last_seen_table();
`ifdef KL_CNP_EMS_ONLY
  localparam int unsigned Rows = ROW_STORES + 1;
`else
  localparam int unsigned Rows = 16;
`endif
  localparam int unsigned RowBits = $clog2(Rows);

  typedef logic [RowBits-1:0] row_ptr_t;

  function automatic store_t next_store(store_t store);
    return store == store_t'(ROW_STORES - 1) ? '0 : store + 1'b1;
  endfunction

  function automatic store_t prev_store(store_t store);
    return store == '0 ? store_t'(ROW_STORES - 1) : store - 1'b1;
  endfunction

  // state of the scheduler and its reservation table
  logic active;
  store_t out_store;
  logic [RW_BITS-1:0] out_dc;
  logic [RW_BITS-1:0] out_edge;
  time_t out_wait;
  store_t out_ptr;
  kl_lane_ctl_t beat;
  logic [STORE_SLOTS-1:0] valid;
  logic [STORE_SLOTS-1:0][RW_BITS-1:0] dc;
  time_t [STORE_SLOTS-1:0] age;
  logic [STORE_SLOTS-1:0] hit;
  store_t alloc_ptr;
  logic [PortBits-1:0] out_busy;
  logic out_load;

  assign active = kl_cnp_sched.out_q.active;
  assign out_store = kl_cnp_sched.out_q.store;
  assign out_dc = kl_cnp_sched.out_q.dc;
  assign out_edge = kl_cnp_sched.out_q.edge_idx;
  assign out_wait = kl_cnp_sched.out_q.wait_count;
  assign out_ptr = kl_cnp_sched.out_ptr_q;
  assign beat = kl_cnp_sched.beat_q;
  assign valid = kl_cnp_sched.store_valid;
  assign dc = kl_cnp_sched.store_dc;
  assign age = kl_cnp_sched.store_age;
  assign hit = kl_cnp_sched.out_hit;
  assign alloc_ptr = kl_cnp_sched.u_rsv.alloc_ptr_q;
  assign out_busy = kl_cnp_sched.u_rsv.out_busy_q;
  assign out_load = kl_cnp_sched.cmd_next.out_load;

  // These invariants describe EMS rows alone. In the simulator they are checked only while
  // no T-EMS row holds a port, and the proofs take EMS rows alone.
  logic tems_latest_q;
  logic ems_only;
  logic tems_idle;
  logic [Rows-1:0] row_kinds;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tems_latest_q <= 1'b0;
    end else if (kl_cnp_sched.accept) begin
      tems_latest_q <= kl_cnp_sched.rsv_kind == KL_CNP_TEMS;
    end
  end

  for (genvar row = 0; row < Rows; row++) begin : g_kind
    assign row_kinds[row] = kl_cnp_sched.u_props.row_q[row].kind == KL_CNP_TEMS;
  end

  assign tems_idle = kl_cnp_sched.in_kind_q == '0 && kl_cnp_sched.tems_rows_q == '0 &&
      kl_cnp_sched.beat_sel_q == KL_CNP_EMS && kl_cnp_sched.out_sel_q == KL_CNP_EMS;
  assign ems_only = tems_idle && (!tems_latest_q ||
      (kl_cnp_sched.u_rsv.in_busy_q == '0 && kl_cnp_sched.u_rsv.out_busy_q == '0));

  // A row is pending from its accept until its first output is loaded
  logic [STORE_SLOTS-1:0] pending;
  for (genvar store = 0; store < STORE_SLOTS; store++) begin : g_pending
    assign pending[store] = valid[store] && age[store] <= GoAge[dc[store]];
  end

  store_t latest;
  store_t first_pending;
  assign latest = prev_store(alloc_ptr);
  assign first_pending = active ? next_store(out_ptr) : out_ptr;

  // output port and output times
  logic port_ok;
  logic due_ok;
  assign port_ok = !out_load || !beat.valid || beat.beat == BEAT_BITS'(MSG_LEN - 1);
  always_comb begin
    due_ok = 1'b1;
    for (int store = 0; store < ROW_STORES; store++) begin
      if (valid[store] && age[store] == GoAge[dc[store]]) begin
        due_ok = due_ok && kl_cnp_sched.out_go && out_ptr == store_t'(store);
      end
    end
  end

  // the row being sent
  logic active_ok;
  logic tail_ok;
  assign active_ok = !active || (out_store == out_ptr && valid[out_store] && dc[out_store] == out_dc &&
      out_edge <= out_dc - RW_BITS'(2) && out_wait >= time_t'(1) && out_wait <= time_t'(MSG_LEN) &&
      int'(age[out_store]) == int'(GoAge[out_dc]) + MSG_LEN * int'(out_dc - RW_BITS'(2) - out_edge) +
      MSG_LEN + 1 - int'(out_wait) && beat.valid && beat.beat == BEAT_BITS'(time_t'(MSG_LEN) - out_wait) &&
      beat.edge_idx == out_edge + 1'b1 && beat.dc == out_dc && beat.tag == kl_cnp_sched.out_q.tag);
  assign tail_ok = active || !beat.valid || beat.edge_idx == '0;

  // stores, pointers and hit flags
  logic stores_ok;
  always_comb begin
    stores_ok = alloc_ptr < store_t'(ROW_STORES) && out_ptr < store_t'(ROW_STORES);
    for (int store = 0; store < STORE_SLOTS; store++) begin
      if (!valid[store]) begin
        stores_ok = stores_ok && dc[store] == '0 && !hit[store];
      end
      if (store >= ROW_STORES) begin
        stores_ok = stores_ok && !valid[store];
      end else if (valid[store]) begin
        stores_ok = stores_ok && dc[store] >= RW_BITS'(MinDc) && dc[store] <= RW_BITS'(MaxDc) &&
            hit[store] == (age[store] == GoAge[dc[store]]);
      end
      if (valid[store] && store_t'(store) != latest) begin
        stores_ok = stores_ok && (age[store] > age[latest] || age[latest] == '1);
      end
    end
    stores_ok = stores_ok && (valid[latest] || out_busy == '0);
    if (valid[latest]) begin
      stores_ok = stores_ok && out_busy ==
          (int'(age[latest]) >= int'(EndAge[dc[latest]]) + 2 ? '0 :
           EndAge[dc[latest]] + time_t'(2) - age[latest]);
    end
  end

  // Pending rows wait in store order from the output pointer, and each leaves the port
  // free for the one after it
  logic order_ok;
  always_comb begin
    order_ok = !active || !pending[out_ptr];
    for (int store = 0; store < ROW_STORES; store++) begin
      if (pending[store]) begin
        if (store_t'(store) != first_pending) begin
          order_ok = order_ok && pending[prev_store(store_t'(store))] &&
              age[prev_store(store_t'(store))] > age[store];
        end
        if (active) begin
          order_ok = order_ok &&
              int'(age[out_store]) - int'(age[store]) >= int'(EndAge[out_dc]) - int'(GoAge[dc[store]]);
        end
        if (!active && beat.valid) begin
          order_ok = order_ok &&
              int'(GoAge[dc[store]]) - int'(age[store]) >= MSG_LEN - 1 - int'(beat.beat);
        end
        for (int other = 0; other < ROW_STORES; other++) begin
          if (pending[other] && age[other] > age[store]) begin
            order_ok = order_ok &&
                int'(age[other]) - int'(age[store]) >= int'(EndAge[dc[other]]) - int'(GoAge[dc[store]]);
          end
        end
        order_ok = order_ok && int'(out_busy) + int'(age[store]) >= int'(EndAge[dc[store]]) + 2;
      end
    end
    begin
      store_t after_pending;
      after_pending = first_pending;
      for (int store = 0; store < ROW_STORES; store++) begin
        if (pending[store]) after_pending = next_store(after_pending);
      end
      order_ok = order_ok && after_pending == alloc_ptr;
    end
    if (active) begin
      order_ok = order_ok && int'(out_busy) + int'(age[out_store]) >= int'(EndAge[out_dc]) + 2;
    end
    if (!active && beat.valid) begin
      order_ok = order_ok && int'(out_busy) + int'(beat.beat) >= MSG_LEN + 1;
    end
  end

  // reference rows of the property module
  row_ptr_t end_ptr;
  row_ptr_t write_ptr;
  logic [RowBits:0] row_count;
  logic [Rows-1:0] alive;
  logic [Rows-1:0][RW_BITS-1:0] row_dc;
  time_t [Rows-1:0] row_age;
  logic [Rows-1:0][RW_BITS:0] row_next;
  logic [Rows-1:0][RW_BITS:0] next_expected;

  assign end_ptr = kl_cnp_sched.u_props.end_ptr_q;
  assign write_ptr = kl_cnp_sched.u_props.write_ptr_q;
  // four rows can be alive for a cycle, while the oldest sends its last beats
  assign row_count = write_ptr == end_ptr ? (alive[end_ptr] ? (RowBits + 1)'(Rows) : '0) :
      (RowBits + 1)'(row_ptr_t'(write_ptr - end_ptr));

  for (genvar row = 0; row < Rows; row++) begin : g_row
    assign alive[row] = kl_cnp_sched.u_props.row_q[row].alive;
    assign row_dc[row] = kl_cnp_sched.u_props.row_q[row].dc;
    assign row_age[row] = kl_cnp_sched.u_props.row_q[row].age;
    assign row_next[row] = kl_cnp_sched.u_props.row_q[row].out_next;

    // the next edge whose beat 0 the reference expects at this age
    always_comb begin
      if (int'(row_age[row]) <= int'(LastSeen[row_dc[row]]) - MSG_LEN * (int'(row_dc[row]) - 1)) begin
        next_expected[row] = (RW_BITS + 1)'(row_dc[row]) - 1'b1;
      end else if (row_age[row] <= LastSeen[row_dc[row]]) begin
        next_expected[row] = (RW_BITS + 1)'((LastSeen[row_dc[row]] - row_age[row]) >> BEAT_BITS);
      end else begin
        next_expected[row] = '1;
      end
    end
  end

  function automatic row_ptr_t row_at(row_ptr_t start, int unsigned step);
    return row_ptr_t'(int'(start) + int'(step));
  endfunction

  logic rows_ok;
  always_comb begin
    rows_ok = 1'b1;
    for (int step = 0; step < Rows; step++) begin
      row_ptr_t row;
      row = row_at(end_ptr, step);
      rows_ok = rows_ok && alive[row] == ((RowBits + 1)'(step) < row_count);
      if (alive[row]) begin
        rows_ok = rows_ok && row_dc[row] >= RW_BITS'(MinDc) && row_dc[row] <= RW_BITS'(MaxDc) &&
            row_age[row] >= time_t'(1) && row_age[row] <= EndAge[row_dc[row]] &&
            row_next[row] == next_expected[row];
        if ((RowBits + 1)'(step + 1) < row_count) begin
          rows_ok = rows_ok && int'(row_age[row]) - int'(row_age[row_at(end_ptr, step+1)]) >=
              int'(EndAge[row_dc[row]]) - int'(GoAge[row_dc[row_at(end_ptr, step+1)]]);
        end
      end
    end
  end

  // Each reference row up to its last edge has a store of the same age, and each store
  // whose row has not sent its last edge has a reference row
  logic link_ok;
  always_comb begin
    link_ok = 1'b1;
    for (int row = 0; row < Rows; row++) begin
      if (alive[row] && row_age[row] <= LastSeen[row_dc[row]]) begin
        logic found;
        found = 1'b0;
        for (int store = 0; store < ROW_STORES; store++) begin
          found = found || (valid[store] && dc[store] == row_dc[row] &&
                            int'(age[store]) == int'(row_age[row]) + 1);
        end
        link_ok = link_ok && found;
      end
    end
    if (row_count != '0) begin
      link_ok = link_ok && valid[latest] && dc[latest] == row_dc[write_ptr-1'b1] &&
          int'(age[latest]) == int'(row_age[write_ptr-1'b1]) + 1;
    end
    for (int store = 0; store < ROW_STORES; store++) begin
      if (valid[store] && int'(age[store]) <= int'(LastSeen[dc[store]]) + 1) begin
        logic found;
        found = 1'b0;
        for (int row = 0; row < Rows; row++) begin
          found = found || (alive[row] && row_dc[row] == dc[store] &&
                            int'(row_age[row]) + 1 == int'(age[store]));
        end
        link_ok = link_ok && found;
      end
    end
  end

  // The oldest reference row is the one on the port, or in its last cycle, or pending
  logic head_ok;
  row_ptr_t second;
  logic head_final;
  assign second = end_ptr + 1'b1;
  assign head_final = alive[end_ptr] && row_age[end_ptr] == EndAge[row_dc[end_ptr]];

  always_comb begin
    head_ok = 1'b1;
    if (active) begin
      head_ok = (alive[end_ptr] && row_dc[end_ptr] == out_dc &&
                 int'(row_age[end_ptr]) + 1 == int'(age[out_store])) ||
          (head_final && alive[second] && row_dc[second] == out_dc &&
           int'(row_age[second]) + 1 == int'(age[out_store]));
    end else if (beat.valid) begin
      head_ok = alive[end_ptr] && row_dc[end_ptr] == beat.dc &&
          int'(row_age[end_ptr]) == int'(LastSeen[beat.dc]) - 1 + int'(beat.beat);
    end else if (alive[end_ptr]) begin
      head_ok = head_final || int'(row_age[end_ptr]) + 1 <= int'(GoAge[row_dc[end_ptr]]);
    end
  end

`ifdef FORMAL
  cs_ems_idle :
  assert property (@(posedge clk) disable iff (!rst_n) tems_idle && row_kinds == '0);
  cs_rows :
  assert property (@(posedge clk) disable iff (!rst_n) rows_ok);
  cs_link :
  assert property (@(posedge clk) disable iff (!rst_n) link_ok);
  cs_head :
  assert property (@(posedge clk) disable iff (!rst_n) head_ok);
  cs_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) port_ok);
  cs_go_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) due_ok);
  cs_active :
  assert property (@(posedge clk) disable iff (!rst_n) active_ok);
  cs_tail :
  assert property (@(posedge clk) disable iff (!rst_n) tail_ok);
  cs_stores :
  assert property (@(posedge clk) disable iff (!rst_n) stores_ok);
  cs_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);
`else
  /* verilator lint_off SYNCASYNCNET */
  cs_rows :
  assert property (@(posedge clk) disable iff (!rst_n) ems_only |-> rows_ok)
  else $error("kl_cnp_sched_lemmas: reference rows out of order or out of step with their ages");

  cs_link :
  assert property (@(posedge clk) disable iff (!rst_n) ems_only |-> link_ok)
  else $error("kl_cnp_sched_lemmas: reference row without a row store of its age, or the reverse");

  cs_head :
  assert property (@(posedge clk) disable iff (!rst_n) ems_only |-> head_ok)
  else $error("kl_cnp_sched_lemmas: oldest reference row is not the one on the output port");

  cs_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) ems_only |-> port_ok)
  else $error("kl_cnp_sched_lemmas: output loaded while the port is mid-message");

  cs_go_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) ems_only |-> due_ok)
  else $error("kl_cnp_sched_lemmas: row not taken by the output sequencer at its start age");

  cs_active :
  assert property (@(posedge clk) disable iff (!rst_n) ems_only |-> active_ok)
  else $error("kl_cnp_sched_lemmas: output sequencer out of step with its row store");

  cs_tail :
  assert property (@(posedge clk) disable iff (!rst_n) ems_only |-> tail_ok)
  else $error("kl_cnp_sched_lemmas: port busy after a row without an edge in flight");

  cs_stores :
  assert property (@(posedge clk) disable iff (!rst_n) ems_only |-> stores_ok)
  else
    $error(
        "kl_cnp_sched_lemmas: row stores, pointers, start flags or output busy count inconsistent"
    );

  cs_order :
  assert property (@(posedge clk) disable iff (!rst_n) ems_only |-> order_ok)
  else $error("kl_cnp_sched_lemmas: pending rows out of order or too close on the output port");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

bind kl_cnp_sched kl_cnp_sched_lemmas #(
    .Cfg (Cfg),
    .Lead(Lead)
) u_lemmas (
    .clk  (clk),
    .rst_n(rst_n)
);
