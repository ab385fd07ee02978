// Proof checks on the T-EMS output times of the check-node scheduler, bound into kl_cnp_sched
module kl_tems_cnp_out_props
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
  localparam int unsigned TemsMaxDc = Cfg.max_row_weight;
  localparam int unsigned DcValues = 1 << RW_BITS;
  localparam int unsigned ClockBits = $clog2(Lead + kl_tems_out_start(TemsMaxDc, 0) + 1);
  localparam int unsigned Slots = 8;
  localparam int unsigned SlotBits = $clog2(Slots);
  localparam int unsigned AgeBits = ClockBits + 2;

  typedef logic [ClockBits-1:0] clock_t;
  typedef logic [AgeBits-1:0] age_t;
  typedef age_t age_by_dc_t[DcValues];

  typedef struct packed {
    logic               alive;
    logic [RW_BITS-1:0] dc;
    age_t               age;
  } row_t;

  // Ages from the accept of the first and last output beat, of the load of the first
  // output two cycles before it, and of the last input beat
  function automatic age_by_dc_t age_table(int unsigned what);
    age_by_dc_t ages;
    for (int unsigned dc = 0; dc < DcValues; dc++) begin
      ages[dc] = '0;
      if (dc >= MinDc && dc <= TemsMaxDc) begin
        case (what)
          0: ages[dc] = age_t'(Lead + kl_tems_out_start(dc, 0));
          1: ages[dc] = age_t'(Lead + kl_tems_out_start(dc, dc - 1) + MSG_LEN - 1);
          2: ages[dc] = age_t'(Lead + kl_tems_out_start(dc, 0) - 2);
          default: ages[dc] = age_t'(Lead + MSG_LEN * dc - 1);
        endcase
      end
    end
    return ages;
  endfunction

  localparam age_by_dc_t OutFirst = age_table(0);
  localparam age_by_dc_t OutLast = age_table(1);
  localparam age_by_dc_t GoAge = age_table(2);
  localparam age_by_dc_t InLast = age_table(3);

  // rows in accept order, in the slots of the scheduler's T-EMS queue
  row_t row_q[Slots];
  logic [SlotBits-1:0] write_ptr_q;
  logic accept;

  assign accept = rsv_valid && rsv_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      for (int slot = 0; slot < Slots; slot++) begin
        row_q[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (row_q[slot].alive) begin
          if (row_q[slot].age >= OutLast[row_q[slot].dc]) begin
            row_q[slot].alive <= 1'b0;
          end else begin
            row_q[slot].age <= row_q[slot].age + 1'b1;
          end
        end
      end
      if (accept) begin
        row_q[write_ptr_q] <= '{alive: 1'b1, dc: rsv_dc, age: age_t'(1)};
        write_ptr_q <= write_ptr_q + 1'b1;
      end
    end
  end

  // the beat that the rows give at an age offset, without the tag
  function automatic kl_lane_ctl_t expected_beat(int unsigned ahead);
    kl_lane_ctl_t beat;
    beat = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      age_t age;
      age_t step;
      age = row_q[slot].age + age_t'(ahead);
      step = age - OutFirst[row_q[slot].dc];
      if (row_q[slot].alive && age >= OutFirst[row_q[slot].dc] && age <= OutLast[row_q[slot].dc]) begin
        beat.valid = 1'b1;
        beat.beat = step[BEAT_BITS-1:0];
        beat.edge_idx = RW_BITS'(step >> BEAT_BITS);
        beat.dc = row_q[slot].dc;
      end
    end
    return beat;
  endfunction

  function automatic kl_lane_ctl_t untagged(kl_lane_ctl_t beat);
    kl_lane_ctl_t result;
    result = beat;
    result.tag = '0;
    return result;
  endfunction

  logic out_ok;

  assign out_ok = untagged(out_ctl) == expected_beat(0) && (!out_ctl.valid || out_sel == KL_CNP_TEMS);

  // invariants on the scheduler's queue, beat registers and idle EMS side
  logic [SlotBits-1:0] read_ptr;
  logic [SlotBits:0] rows;
  clock_t clock;
  logic queue_ok;
  logic order_ok;
  logic entries_ok;
  logic rows_ok;

  assign read_ptr = kl_cnp_sched.tems_rd_ptr_q;
  assign rows = kl_cnp_sched.tems_rows_q;
  assign clock = kl_cnp_sched.clock_q;

  // rows are contiguous up to the write pointer and apart by their port times
  logic [Slots-1:0] pending;
  logic [Slots-1:0] queued;
  logic [Slots-1:0] spaced;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    localparam int unsigned Next = (slot + 1) % Slots;
    assign pending[slot] = row_q[slot].alive && row_q[slot].age <= GoAge[row_q[slot].dc];
    assign queued[slot] = SlotBits'(SlotBits'(slot) - read_ptr) < rows[SlotBits-1:0] ||
        rows == (SlotBits + 1)'(Slots);
    assign spaced[slot] = row_q[Next].alive && row_q[slot].age > row_q[Next].age &&
        row_q[slot].age - row_q[Next].age > InLast[row_q[slot].dc] - age_t'(Lead) &&
        row_q[slot].age - row_q[Next].age + OutFirst[row_q[Next].dc] > OutLast[row_q[slot].dc];
  end

  always_comb begin
    queue_ok = kl_cnp_sched.tems_wr_ptr_q == write_ptr_q && rows <= (SlotBits + 1)'(Slots) &&
        write_ptr_q == read_ptr + rows[SlotBits-1:0] &&
        untagged(kl_cnp_sched.beat_q) == expected_beat(1) &&
        (!kl_cnp_sched.beat_q.valid || kl_cnp_sched.beat_sel_q == KL_CNP_TEMS) &&
        kl_cnp_sched.u_rsv.store_valid_q == '0 && !kl_cnp_sched.out_q.active;
    rows_ok = 1'b1;
    order_ok = 1'b1;
    entries_ok = 1'b1;

    // the latest row is the one that the reservation's own check keeps
    if (row_q[write_ptr_q - 1'b1].alive ? !kl_cnp_sched.u_rsv.u_tems_props.latest_valid_q ||
        kl_cnp_sched.u_rsv.u_tems_props.latest_kind_q != KL_CNP_TEMS ||
        kl_cnp_sched.u_rsv.u_tems_props.latest_dc_q != row_q[write_ptr_q - 1'b1].dc ||
        kl_cnp_sched.u_rsv.u_tems_props.latest_age_q != row_q[write_ptr_q - 1'b1].age
        : kl_cnp_sched.u_rsv.u_tems_props.latest_valid_q &&
        kl_cnp_sched.u_rsv.u_tems_props.latest_age_q <= kl_cnp_sched.u_rsv.u_tems_props.out_last) begin
      rows_ok = 1'b0;
    end

    for (int slot = 0; slot < Slots; slot++) begin
      if (pending[slot] != queued[slot]) order_ok = 1'b0;
      if (pending[slot] && (kl_cnp_sched.tems_dc_q[slot] != row_q[slot].dc ||
          kl_cnp_sched.tems_due_q[slot] != clock + clock_t'(GoAge[row_q[slot].dc] - row_q[slot].age))) begin
        entries_ok = 1'b0;
      end
      if (row_q[slot].alive && (row_q[slot].dc < RW_BITS'(MinDc) || row_q[slot].dc > RW_BITS'(TemsMaxDc)
          || row_q[slot].age == '0 || row_q[slot].age > OutLast[row_q[slot].dc])) begin
        rows_ok = 1'b0;
      end
      if (row_q[slot].alive && int'(write_ptr_q) != (slot + 1) % Slots && !spaced[slot]) begin
        rows_ok = 1'b0;
      end
    end
  end

  env_tems: assume property (@(posedge clk) disable iff (!rst_n) rsv_kind == KL_CNP_TEMS);

  to_out: assert property (@(posedge clk) disable iff (!rst_n) out_ok);
  to_queue: assert property (@(posedge clk) disable iff (!rst_n) queue_ok);
  to_order: assert property (@(posedge clk) disable iff (!rst_n) order_ok);
  to_entries: assert property (@(posedge clk) disable iff (!rst_n) entries_ok);
  to_rows: assert property (@(posedge clk) disable iff (!rst_n) rows_ok);

endmodule

bind kl_cnp_sched kl_tems_cnp_out_props #(.Cfg(Cfg), .Lead(Lead)) u_tems_out (.*);
