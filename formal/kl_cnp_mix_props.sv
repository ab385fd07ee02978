// Output times of the check-node scheduler with EMS and T-EMS rows mixed, bound into kl_cnp_sched
module kl_cnp_mix_props
  import kl_pkg::*;
  import kl_cnp_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter int unsigned Lead = 32
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     rsv_valid,
    input logic       [RW_BITS-1:0] rsv_dc,
    input kl_cnp_kind_t             rsv_kind,
    input logic                     rsv_ready,
    input kl_lane_ctl_t             out_ctl,
    input kl_cnp_kind_t             out_sel
);

  localparam int unsigned MinDc = Cfg.min_row_weight;
  localparam int unsigned EmsMaxDc = Cfg.ems_max_row_weight;
  localparam int unsigned TemsMaxDc = Cfg.max_row_weight;
  localparam int unsigned DcValues = 1 << RW_BITS;
  localparam int unsigned LastMax = Lead + (kl_tems_life(TemsMaxDc) > kl_cnp_life(EmsMaxDc) ?
      kl_tems_life(TemsMaxDc) : kl_cnp_life(EmsMaxDc));
  localparam int unsigned AgeBits = $clog2(2 * LastMax + 4);
  localparam int unsigned TimeBits = kl_cnp_time_bits(MinDc, EmsMaxDc, Lead);
  localparam int unsigned ClockBits = $clog2(Lead + kl_tems_out_start(TemsMaxDc, 0) + 1);
  localparam int unsigned QueueBits = 3;
  localparam int unsigned Queue = 1 << QueueBits;
`ifdef FORMAL
  // T-EMS rows by their slot in the scheduler's queue, then EMS rows by their row store
  localparam int unsigned Rows = Queue + STORE_SLOTS;
`else
  // rows in accept order, where a long T-EMS row outlives many short rows behind it
  localparam int unsigned Rows = 32;
`endif
  localparam int unsigned RowBits = $clog2(Rows);

  typedef logic [AgeBits-1:0] age_t;
  typedef age_t age_by_row_t[2*DcValues];
  typedef logic [RowBits-1:0] row_ptr_t;
  typedef logic [STORE_BITS-1:0] store_t;
  typedef logic [ClockBits-1:0] clock_t;
  typedef logic [TimeBits-1:0] time_t;

  // Ages from the accept, index {kind, dc}: first and last output beat, the cycle that
  // loads the first output and the cycle that loads an EMS row's last one
  function automatic age_by_row_t age_table(int unsigned what);
    age_by_row_t ages;
    for (int unsigned kind = 0; kind < 2; kind++) begin
      for (int unsigned dc = 0; dc < DcValues; dc++) begin
        logic tems;
        int unsigned first;
        int unsigned last;
        tems = kind == int'(KL_CNP_TEMS);
        ages[kind*DcValues+dc] = '0;
        if (dc >= MinDc && dc <= (tems ? TemsMaxDc : EmsMaxDc)) begin
          first = Lead + kl_kind_out_start(kl_cnp_kind_t'(kind), dc, tems ? 0 : dc - 1);
          last = Lead + kl_kind_out_start(kl_cnp_kind_t'(kind), dc, tems ? dc - 1 : 0) + MSG_LEN - 1;
          case (what)
            0: ages[kind*DcValues+dc] = age_t'(first);
            1: ages[kind*DcValues+dc] = age_t'(last);
            2: ages[kind*DcValues+dc] = age_t'(first - 2);
            default: ages[kind*DcValues+dc] = age_t'(last - MSG_LEN - 1);
          endcase
        end
      end
    end
    return ages;
  endfunction

  localparam age_by_row_t OutFirst = age_table(0);
  localparam age_by_row_t OutLast = age_table(1);
  localparam age_by_row_t GoAge = age_table(2);
  localparam age_by_row_t LoadLast = age_table(3);

  typedef struct packed {
    logic               alive;
    kl_cnp_kind_t       kind;
    logic [RW_BITS-1:0] dc;
    age_t               age;
  } row_t;

  // admitted rows until their last output beat
  logic accept;
  row_t row_q[Rows];
  row_ptr_t write_ptr;

`ifdef FORMAL
  assign write_ptr = rsv_kind == KL_CNP_TEMS ? row_ptr_t'(kl_cnp_sched.tems_wr_ptr_q) :
      row_ptr_t'(Queue) + row_ptr_t'(kl_cnp_sched.u_rsv.alloc_ptr_q);
`else
  row_ptr_t write_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (accept) begin
      write_ptr_q <= write_ptr_q + 1'b1;
    end
  end

  assign write_ptr = write_ptr_q;
`endif

  assign accept = rsv_valid && rsv_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int row = 0; row < Rows; row++) begin
        row_q[row] <= '0;
      end
    end else begin
      for (int row = 0; row < Rows; row++) begin
        if (row_q[row].alive) begin
          if (row_q[row].age >= OutLast[{row_q[row].kind, row_q[row].dc}]) begin
            row_q[row].alive <= 1'b0;
          end else begin
            row_q[row].age <= row_q[row].age + 1'b1;
          end
        end
      end
      if (accept) begin
        row_q[write_ptr] <= '{alive: 1'b1, kind: rsv_kind, dc: rsv_dc, age: age_t'(1)};
      end
    end
  end

  // the beat that the rows give at an age offset, without the tag, and its kind
  typedef struct packed {
    kl_cnp_kind_t kind;
    kl_lane_ctl_t beat;
  } out_t;

  function automatic out_t expected(int unsigned ahead);
    out_t result;
    result = '0;
    for (int index = 0; index < Rows; index++) begin
      row_t row;
      age_t age;
      age_t step;
      logic [RW_BITS-1:0] count;
      row = row_q[index];
      age = row.age + age_t'(ahead);
      step = age - OutFirst[{row.kind, row.dc}];
      count = RW_BITS'(step >> BEAT_BITS);
      if (row.alive && age >= OutFirst[{row.kind, row.dc}] && age <= OutLast[{row.kind, row.dc}]) begin
        result.kind = row.kind;
        result.beat.valid = 1'b1;
        result.beat.beat = step[BEAT_BITS-1:0];
        result.beat.edge_idx = row.kind == KL_CNP_TEMS ? count : row.dc - 1'b1 - count;
        result.beat.dc = row.dc;
      end
    end
    return result;
  endfunction

  function automatic kl_lane_ctl_t untagged(kl_lane_ctl_t beat);
    kl_lane_ctl_t result;
    result = beat;
    result.tag = '0;
    return result;
  endfunction

  out_t want_out;
  logic out_ok;

  assign want_out = expected(0);
  assign out_ok = untagged(out_ctl) == want_out.beat && (!out_ctl.valid || out_sel == want_out.kind);

`ifdef FORMAL
  // state of the scheduler, its reservation table and the table's own port check
  logic active;
  store_t out_store;
  logic [RW_BITS-1:0] out_dc;
  logic [RW_BITS-1:0] out_edge;
  time_t out_wait;
  store_t out_ptr;
  store_t alloc_ptr;
  logic [STORE_SLOTS-1:0] valid;
  logic [STORE_SLOTS-1:0][RW_BITS-1:0] store_dc;
  time_t [STORE_SLOTS-1:0] store_age;
  logic [STORE_SLOTS-1:0] hit;
  logic [QueueBits-1:0] read_ptr;
  logic [QueueBits-1:0] queue_ptr;
  logic [QueueBits:0] queued;
  clock_t clock;
  logic latest_valid;
  kl_cnp_kind_t latest_kind;
  logic [RW_BITS-1:0] latest_dc;
  int unsigned latest_age;
  int unsigned latest_last;

  assign active = kl_cnp_sched.out_q.active;
  assign out_store = kl_cnp_sched.out_q.store;
  assign out_dc = kl_cnp_sched.out_q.dc;
  assign out_edge = kl_cnp_sched.out_q.edge_idx;
  assign out_wait = kl_cnp_sched.out_q.wait_count;
  assign out_ptr = kl_cnp_sched.out_ptr_q;
  assign alloc_ptr = kl_cnp_sched.u_rsv.alloc_ptr_q;
  assign valid = kl_cnp_sched.store_valid;
  assign store_dc = kl_cnp_sched.store_dc;
  assign store_age = kl_cnp_sched.store_age;
  assign hit = kl_cnp_sched.out_hit;
  assign read_ptr = kl_cnp_sched.tems_rd_ptr_q;
  assign queue_ptr = kl_cnp_sched.tems_wr_ptr_q;
  assign queued = kl_cnp_sched.tems_rows_q;
  assign clock = kl_cnp_sched.clock_q;
  assign latest_valid = kl_cnp_sched.u_rsv.u_tems_props.latest_valid_q;
  assign latest_kind = kl_cnp_sched.u_rsv.u_tems_props.latest_kind_q;
  assign latest_dc = kl_cnp_sched.u_rsv.u_tems_props.latest_dc_q;
  assign latest_age = int'(kl_cnp_sched.u_rsv.u_tems_props.latest_age_q);
  assign latest_last = int'(kl_cnp_sched.u_rsv.u_tems_props.out_last);

  if (Lead != 1) begin : g_lead_check
    $error("kl_cnp_mix_props: the proof names EMS rows by their row store, which needs a lead of 1");
  end

  function automatic store_t store_after(store_t store);
    return store == store_t'(ROW_STORES - 1) ? '0 : store + 1'b1;
  endfunction

  function automatic store_t store_before(store_t store);
    return store == '0 ? store_t'(ROW_STORES - 1) : store - 1'b1;
  endfunction

  // rows waiting for their first output, and the EMS row on the output sequencer
  logic [Rows-1:0] alive;
  logic [Rows-1:0] pending;
  logic [STORE_SLOTS-1:0] sending;
  row_t ems[STORE_SLOTS];

  for (genvar index = 0; index < Rows; index++) begin : g_row
    assign alive[index] = row_q[index].alive;
    assign pending[index] = row_q[index].alive && row_q[index].age <= GoAge[{row_q[index].kind, row_q[index].dc}];
  end

  for (genvar store = 0; store < STORE_SLOTS; store++) begin : g_store
    assign ems[store] = row_q[Queue+store];
    assign sending[store] = ems[store].alive && ems[store].age > GoAge[{1'b0, ems[store].dc}] &&
        ems[store].age <= LoadLast[{1'b0, ems[store].dc}];
  end

  // Rows are in range, and every two rows leave the output port to each other whatever
  // their kinds
  logic rows_ok;
  always_comb begin
    rows_ok = !alive[Rows-1];
    for (int index = 0; index < Rows; index++) begin
      row_t row;
      row = row_q[index];
      if (row.alive) begin
        rows_ok = rows_ok && row.kind == (index < Queue ? KL_CNP_TEMS : KL_CNP_EMS) &&
            row.dc >= RW_BITS'(MinDc) && OutLast[{row.kind, row.dc}] != '0 &&
            row.age != '0 && row.age <= OutLast[{row.kind, row.dc}];
      end
      for (int other = index + 1; other < Rows; other++) begin
        row_t younger;
        row_t older;
        if (row.alive && row_q[other].alive) begin
          rows_ok = rows_ok && row.age != row_q[other].age;
          older = row.age > row_q[other].age ? row : row_q[other];
          younger = row.age > row_q[other].age ? row_q[other] : row;
          rows_ok = rows_ok && older.age + OutFirst[{younger.kind, younger.dc}] >
              younger.age + OutLast[{older.kind, older.dc}];
        end
      end
    end
  end

  // the newest row is the one that the reservation's port check keeps
  logic latest_ok;
  always_comb begin
    latest_ok = 1'b1;
    if (latest_valid && latest_age <= latest_last) begin
      row_t row;
      row = row_q[latest_kind == KL_CNP_TEMS ? row_ptr_t'(QueueBits'(queue_ptr - 1'b1)) :
          row_ptr_t'(Queue) + row_ptr_t'(store_before(alloc_ptr))];
      latest_ok = row.alive && row.kind == latest_kind && row.dc == latest_dc && int'(row.age) == latest_age;
      for (int index = 0; index < Rows; index++) begin
        if (alive[index] && int'(row_q[index].age) < latest_age) latest_ok = 1'b0;
      end
    end else begin
      latest_ok = alive == '0;
    end
  end

  // T-EMS rows take the scheduler's queue slots in order and wait there from its read pointer
  logic queue_ok;
  logic [Queue-1:0] chained;

  for (genvar slot = 0; slot < Queue; slot++) begin : g_chain
    localparam int unsigned Next = (slot + 1) % Queue;
    assign chained[slot] = !row_q[slot].alive || QueueBits'(Next) == queue_ptr ||
        (row_q[Next].alive && row_q[Next].age < row_q[slot].age);
  end

  always_comb begin
    queue_ok = queued <= (QueueBits + 1)'(Queue) && queue_ptr == read_ptr + queued[QueueBits-1:0] &&
        !alive[queue_ptr] && chained == '1;
    for (int slot = 0; slot < Queue; slot++) begin
      logic queued_slot;
      queued_slot = QueueBits'(QueueBits'(slot) - read_ptr) < queued[QueueBits-1:0] ||
          queued == (QueueBits + 1)'(Queue);
      queue_ok = queue_ok && pending[slot] == queued_slot;
      if (pending[slot]) begin
        queue_ok = queue_ok && kl_cnp_sched.tems_dc_q[slot] == row_q[slot].dc &&
            kl_cnp_sched.tems_due_q[slot] == clock + clock_t'(GoAge[{1'b1, row_q[slot].dc}] - row_q[slot].age);
      end
    end
    if (kl_cnp_sched.u_rsv.tems_port_fits_q != '0) begin
      queue_ok = queue_ok && queued < (QueueBits + 1)'(Queue);
    end
  end

  // EMS rows hold their row stores, taken in store order, until their last output is loaded
  logic stores_ok;
  always_comb begin
    stores_ok = alloc_ptr < store_t'(ROW_STORES) && out_ptr < store_t'(ROW_STORES);
    for (int store = 0; store < STORE_SLOTS; store++) begin
      if (!valid[store]) begin
        stores_ok = stores_ok && !hit[store] && store_age[store] == '1 && store_dc[store] == '0 && !ems[store].alive;
      end else begin
        stores_ok = stores_ok && store < ROW_STORES && store_dc[store] >= RW_BITS'(MinDc) &&
            store_dc[store] <= RW_BITS'(EmsMaxDc) &&
            hit[store] == (int'(store_age[store]) == int'(GoAge[{1'b0, store_dc[store]}]) + 1);
        if (int'(store_age[store]) <= int'(LoadLast[{1'b0, store_dc[store]}]) + 1) begin
          stores_ok = stores_ok && ems[store].alive && ems[store].dc == store_dc[store] &&
              int'(ems[store].age) + 1 == int'(store_age[store]);
        end
      end
      if (ems[store].alive && ems[store].age <= LoadLast[{1'b0, ems[store].dc}]) begin
        stores_ok = stores_ok && valid[store] && store_dc[store] == ems[store].dc &&
            int'(store_age[store]) == int'(ems[store].age) + 1;
      end
      if (store < ROW_STORES && ems[store].alive && store_t'(store) != store_before(alloc_ptr)) begin
        stores_ok = stores_ok && ems[store_after(store_t'(store))].alive &&
            ems[store_after(store_t'(store))].age < ems[store].age;
      end
    end
    // a fit hands on a store only in its old row's last cycle or later
    if (kl_cnp_sched.u_rsv.fits_q != '0 && ems[alloc_ptr].alive) begin
      stores_ok = stores_ok && ems[alloc_ptr].age == OutLast[{1'b0, ems[alloc_ptr].dc}];
    end
  end

  // the output sequencer works on the one EMS row between its first and last load
  logic out_seq_ok;
  always_comb begin
    out_seq_ok = active == (sending != '0);
    for (int store = 0; store < ROW_STORES; store++) begin
      row_t row;
      row = ems[store];
      if (sending[store]) begin
        out_seq_ok = out_seq_ok && out_store == store_t'(store) && out_ptr == store_t'(store) && out_dc == row.dc &&
            out_edge <= row.dc - RW_BITS'(2) && out_wait >= time_t'(1) && out_wait <= time_t'(MSG_LEN) &&
            int'(row.age) == int'(GoAge[{1'b0, row.dc}]) + MSG_LEN * int'(row.dc - RW_BITS'(2) - out_edge) +
            MSG_LEN + 1 - int'(out_wait);
      end
      if (!active && pending[Queue+store] && !pending[Queue+store_before(store_t'(store))]) begin
        out_seq_ok = out_seq_ok && out_ptr == store_t'(store);
      end
    end
    if (!active && pending[Rows-1:Queue] == '0) out_seq_ok = out_seq_ok && out_ptr == alloc_ptr;
  end

  // the beat registers hold what the rows give one cycle on
  out_t want_beat;
  logic beat_ok;

  assign want_beat = expected(1);
  assign beat_ok = untagged(kl_cnp_sched.beat_q) == want_beat.beat &&
      (!want_beat.beat.valid || kl_cnp_sched.beat_sel_q == want_beat.kind);

  cm_out: assert property (@(posedge clk) disable iff (!rst_n) out_ok);

  cm_beat: assert property (@(posedge clk) disable iff (!rst_n) beat_ok);
  cm_rows: assert property (@(posedge clk) disable iff (!rst_n) rows_ok);
  cm_latest: assert property (@(posedge clk) disable iff (!rst_n) latest_ok);
  cm_queue: assert property (@(posedge clk) disable iff (!rst_n) queue_ok);
  cm_stores: assert property (@(posedge clk) disable iff (!rst_n) stores_ok);
  cm_out_seq: assert property (@(posedge clk) disable iff (!rst_n) out_seq_ok);
`else
  /* verilator lint_off SYNCASYNCNET */
  cm_out: assert property (@(posedge clk) disable iff (!rst_n) out_ctl.valid || want_out.beat.valid |-> out_ok)
  else $error("kl_cnp_mix_props: output beat %0d of edge %0d off the admitted rows' times", out_ctl.beat,
              out_ctl.edge_idx);

  cm_room: assert property (@(posedge clk) disable iff (!rst_n) accept |-> !row_q[write_ptr].alive)
  else $error("kl_cnp_mix_props: more rows in flight than the check keeps");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

bind kl_cnp_sched kl_cnp_mix_props #(.Cfg(Cfg), .Lead(Lead)) u_mix (.*);
