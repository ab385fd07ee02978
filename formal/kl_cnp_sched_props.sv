// Checks on the check-node reservations, bound into every kl_cnp_sched
module kl_cnp_sched_props
  import kl_pkg::*;
  import kl_cnp_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter int unsigned Lead = 32
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         rsv_valid,
    input logic           [RW_BITS-1:0] rsv_dc,
    input kl_cnp_kind_t                 rsv_kind,
    input logic                         rsv_ready,
    input kl_lane_ctl_t                 in_ctl,
    input kl_cnp_cmd_t                  cmd,
    input kl_lane_ctl_t                 out_ctl,
    input kl_cnp_kind_t                 out_sel
);

  localparam int unsigned Ecn = Cfg.ecn_cycles;
  localparam int unsigned MinDc = Cfg.min_row_weight;
  localparam int unsigned MaxDc = Cfg.ems_max_row_weight;
  localparam int unsigned DcValues = 1 << RW_BITS;
`ifdef KL_CNP_EMS_ONLY
  // one more row than there are stores, so an overbooking shows
  localparam int unsigned TemsMaxDc = 0;
  localparam int unsigned Rows = ROW_STORES + 1;
`else
  // T-EMS rows take no store, and several can wait for the output port
  localparam int unsigned TemsMaxDc = Cfg.max_row_weight;
  localparam int unsigned Rows = 16;
`endif
  localparam int unsigned RowBits = $clog2(Rows);
  localparam int unsigned AgeBits = $clog2(Lead + kl_cnp_out_start(MaxDc, 0) + MSG_LEN + 4 +
      (TemsMaxDc == 0 ? 0 : kl_tems_life(TemsMaxDc)));
  localparam int unsigned GapBits = $clog2(Ecn + 1);

  typedef logic [AgeBits-1:0] age_t;
  typedef age_t out_table_t[2*DcValues*DcValues];

  // first output beat of edge k, counted from the accept, by kind
  function automatic out_table_t out_table();
    out_table_t starts;
    for (int unsigned dc = 0; dc < DcValues; dc++) begin
      for (int unsigned k = 0; k < DcValues; k++) begin
        starts[dc*DcValues+k] = '0;
        starts[DcValues*DcValues+dc*DcValues+k] = '0;
        if (dc >= MinDc && dc <= MaxDc && k < dc) starts[dc*DcValues+k] = age_t'(Lead + kl_cnp_out_start(dc, k));
        if (dc >= MinDc && dc <= TemsMaxDc && k < dc) begin
          starts[DcValues*DcValues+dc*DcValues+k] = age_t'(Lead + kl_tems_out_start(dc, k));
        end
      end
    end
    return starts;
  endfunction

  localparam out_table_t OutStart = out_table();

  typedef struct packed {
    logic               alive;
    kl_cnp_kind_t       kind;
    logic [RW_BITS-1:0] dc;
    age_t               age;
    logic [RW_BITS-1:0] fwd_left;
    logic [RW_BITS-1:0] bwd_left;
    logic [RW_BITS-1:0] merge_left;
    logic [RW_BITS:0]   out_next;
  } row_t;

  logic accept;
  assign accept = rsv_valid && rsv_ready;

  // rows in accept order, the oldest at the end pointer
  row_t row_q[Rows];
  logic [RowBits-1:0] write_ptr_q;
  logic [RowBits-1:0] end_ptr_q;
  logic [RowBits:0] alive_count;

  // rows that hold a row store
  always_comb begin
    alive_count = '0;
    for (int row = 0; row < Rows; row++) begin
      alive_count = alive_count + (RowBits + 1)'(row_q[row].alive && row_q[row].kind == KL_CNP_EMS);
    end
  end

  function automatic logic [RowBits:0] oldest(input row_t rows[Rows], input logic [RowBits-1:0] start,
                                              input logic [1:0] unit);
    for (int step = 0; step < Rows; step++) begin
      logic [RowBits-1:0] index;
      logic wanted;
      index = RowBits'((int'(start) + step) % Rows);
      case (unit)
        2'd0: wanted = rows[index].fwd_left != '0;
        2'd1: wanted = rows[index].bwd_left != '0;
        default: wanted = rows[index].merge_left != '0;
      endcase
      if (rows[index].alive && wanted) return {1'b1, index};
    end
    return '0;
  endfunction

  logic [RowBits:0] fwd_row;
  logic [RowBits:0] bwd_row;
  logic [RowBits:0] merge_row;
  row_t head;

  assign fwd_row = oldest(row_q, end_ptr_q, 2'd0);
  assign bwd_row = oldest(row_q, end_ptr_q, 2'd1);
  assign merge_row = oldest(row_q, end_ptr_q, 2'd2);
  assign head = row_q[end_ptr_q];

  // Output beats: beat 0 of each edge at its fixed time, EMS edges in descending and T-EMS
  // edges in ascending order
  logic out_first;
  logic out_final;
  logic out_on_time;

  assign out_first = out_ctl.valid && out_ctl.beat == '0;
  assign out_final = out_ctl.valid && out_ctl.beat == BEAT_BITS'(MSG_LEN - 1) &&
      out_ctl.edge_idx == (out_sel == KL_CNP_TEMS ? out_ctl.dc - 1'b1 : '0);
  assign out_on_time = head.alive && out_sel == head.kind && out_ctl.dc == head.dc &&
      (RW_BITS + 1)'(out_ctl.edge_idx) == head.out_next &&
      head.age == OutStart[{head.kind, head.dc, out_ctl.edge_idx}];

  // an output starts only at a fixed time
  logic [Rows-1:0] due;
  for (genvar row = 0; row < Rows; row++) begin : g_due
    assign due[row] = row_q[row].alive && row_q[row].out_next < (RW_BITS + 1)'(row_q[row].dc) &&
        row_q[row].age == OutStart[{row_q[row].kind, row_q[row].dc, RW_BITS'(row_q[row].out_next)}];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      end_ptr_q <= '0;
      for (int row = 0; row < Rows; row++) begin
        row_q[row] <= '0;
      end
    end else begin
      for (int row = 0; row < Rows; row++) begin
        if (row_q[row].alive && row_q[row].age != '1) begin
          row_q[row].age <= row_q[row].age + 1'b1;
        end
      end
      if (cmd.fwd_start && fwd_row[RowBits]) begin
        row_q[fwd_row[RowBits-1:0]].fwd_left <= row_q[fwd_row[RowBits-1:0]].fwd_left - 1'b1;
      end
      if (cmd.bwd_start && bwd_row[RowBits]) begin
        row_q[bwd_row[RowBits-1:0]].bwd_left <= row_q[bwd_row[RowBits-1:0]].bwd_left - 1'b1;
      end
      if (cmd.merge_start && merge_row[RowBits]) begin
        row_q[merge_row[RowBits-1:0]].merge_left <= row_q[merge_row[RowBits-1:0]].merge_left - 1'b1;
      end
      if (out_first && head.alive) begin
        row_q[end_ptr_q].out_next <= head.kind == KL_CNP_TEMS ? head.out_next + 1'b1 :
            head.out_next - 1'b1;
      end
      if (out_final && head.alive) begin
        row_q[end_ptr_q].alive <= 1'b0;
        end_ptr_q <= RowBits'((int'(end_ptr_q) + 1) % Rows);
      end
      if (accept) begin
        row_q[write_ptr_q] <= '{
            alive: 1'b1,
            kind: rsv_kind,
            dc: rsv_dc,
            age: age_t'(1),
            fwd_left: rsv_kind == KL_CNP_TEMS ? '0 : rsv_dc - RW_BITS'(2),
            bwd_left: rsv_kind == KL_CNP_TEMS ? '0 : rsv_dc - RW_BITS'(2),
            merge_left: rsv_kind == KL_CNP_TEMS ? '0 : rsv_dc - RW_BITS'(2),
            out_next: rsv_kind == KL_CNP_TEMS ? '0 : (RW_BITS + 1)'(rsv_dc) - 1'b1
        };
        write_ptr_q <= RowBits'((int'(write_ptr_q) + 1) % Rows);
      end
    end
  end

  // cycles since each ECN unit last started an operation
  logic [GapBits-1:0] fwd_gap_q;
  logic [GapBits-1:0] bwd_gap_q;
  logic [GapBits-1:0] merge_gap_q;
  kl_lane_ctl_t out_ctl_q;

  function automatic logic [GapBits-1:0] gap_step(logic [GapBits-1:0] gap, logic start);
    if (start) return GapBits'(1);
    return gap == '1 ? gap : gap + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_gap_q <= '1;
      bwd_gap_q <= '1;
      merge_gap_q <= '1;
      out_ctl_q <= '0;
    end else begin
      fwd_gap_q <= gap_step(fwd_gap_q, cmd.fwd_start);
      bwd_gap_q <= gap_step(bwd_gap_q, cmd.bwd_start);
      merge_gap_q <= gap_step(merge_gap_q, cmd.merge_start);
      out_ctl_q <= out_ctl;
    end
  end

  // the output port carries one message at a time, beat after beat
  logic out_beat_ok;
  assign out_beat_ok = out_ctl.beat == '0
      ? !out_ctl_q.valid || out_ctl_q.beat == BEAT_BITS'(MSG_LEN - 1)
      : out_ctl_q.valid && out_ctl.beat == out_ctl_q.beat + 1'b1 && out_ctl.edge_idx == out_ctl_q.edge_idx
        && out_ctl.dc == out_ctl_q.dc && out_ctl.tag == out_ctl_q.tag;

  // input beats of each row from its first input cycle on, Lead cycles after the accept
  logic [RW_BITS-1:0] in_dc_q;
  logic [RW_BITS+BEAT_BITS-1:0] in_count_q;
  logic [Lead-1:0] in_delay_q;
  logic [Lead-1:0][RW_BITS-1:0] in_delay_dc_q;
  logic in_start;
  logic in_busy;
  logic [RW_BITS-1:0] in_dc;
  logic [RW_BITS+BEAT_BITS-1:0] in_index;

  assign in_start = in_delay_q[Lead-1];
  assign in_busy = in_count_q != '0;
  assign in_dc = in_start ? in_delay_dc_q[Lead-1] : in_dc_q;
  assign in_index = in_start ? '0 : {in_dc_q, BEAT_BITS'(0)} - in_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_delay_q <= '0;
      in_delay_dc_q <= '0;
      in_dc_q <= '0;
      in_count_q <= '0;
    end else begin
      in_delay_q <= {in_delay_q[Lead-2:0], accept};
      in_delay_dc_q <= {in_delay_dc_q[Lead-2:0], rsv_dc};
      if (in_start) begin
        in_dc_q <= in_delay_dc_q[Lead-1];
        in_count_q <= {in_delay_dc_q[Lead-1], BEAT_BITS'(0)} - 1'b1;
      end else if (in_busy) begin
        in_count_q <= in_count_q - 1'b1;
      end
    end
  end

  logic in_expected;
  logic in_ok;
  assign in_expected = in_start || in_busy;
  assign in_ok = in_ctl.valid == in_expected
      && (!in_expected || (in_ctl.dc == in_dc && {in_ctl.edge_idx, in_ctl.beat} == in_index));

`ifdef FORMAL
  env_in: assume property (@(posedge clk) disable iff (!rst_n) in_ok);

  cs_store: assert property (@(posedge clk) disable iff (!rst_n) alive_count <= (RowBits + 1)'(ROW_STORES));
  cs_input: assert property (@(posedge clk) disable iff (!rst_n) !(in_start && in_busy));
  cs_fwd_unit: assert property (@(posedge clk) disable iff (!rst_n)
      !cmd.fwd_start || (fwd_gap_q >= GapBits'(Ecn) && fwd_row[RowBits]));
  cs_bwd_unit: assert property (@(posedge clk) disable iff (!rst_n)
      !cmd.bwd_start || (bwd_gap_q >= GapBits'(Ecn) && bwd_row[RowBits]));
  cs_merge_unit: assert property (@(posedge clk) disable iff (!rst_n)
      !cmd.merge_start || (merge_gap_q >= GapBits'(Ecn) && merge_row[RowBits]));
  cs_out_port: assert property (@(posedge clk) disable iff (!rst_n) !out_ctl.valid || out_beat_ok);
  cs_out_time: assert property (@(posedge clk) disable iff (!rst_n) !out_first || out_on_time);
  cs_out_due: assert property (@(posedge clk) disable iff (!rst_n) !due[end_ptr_q] || out_first);
  cs_row_done: assert property (@(posedge clk) disable iff (!rst_n)
      !out_final || (head.fwd_left == '0 && head.bwd_left == '0 && head.merge_left == '0));
`else
  /* verilator lint_off SYNCASYNCNET */
  env_in: assume property (@(posedge clk) disable iff (!rst_n) in_expected || in_ctl.valid |-> in_ok)
  else $error("kl_cnp_sched_props: input beat outside its row's input slot");

  cs_store: assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> alive_count < (RowBits + 1)'(ROW_STORES) || out_final)
  else $error("kl_cnp_sched_props: row accepted with %0d rows holding the stores", alive_count);

  cs_input: assert property (@(posedge clk) disable iff (!rst_n) in_start |-> !in_busy)
  else $error("kl_cnp_sched_props: two rows on the input port");

  cs_fwd_unit: assert property (@(posedge clk) disable iff (!rst_n)
      cmd.fwd_start |-> fwd_gap_q >= GapBits'(Ecn) && fwd_row[RowBits])
  else $error("kl_cnp_sched_props: forward unit started %0d cycles after its last operation", fwd_gap_q);

  cs_bwd_unit: assert property (@(posedge clk) disable iff (!rst_n)
      cmd.bwd_start |-> bwd_gap_q >= GapBits'(Ecn) && bwd_row[RowBits])
  else $error("kl_cnp_sched_props: backward unit started %0d cycles after its last operation", bwd_gap_q);

  cs_merge_unit: assert property (@(posedge clk) disable iff (!rst_n)
      cmd.merge_start |-> merge_gap_q >= GapBits'(Ecn) && merge_row[RowBits])
  else $error("kl_cnp_sched_props: merge unit started %0d cycles after its last operation", merge_gap_q);

  cs_out_port: assert property (@(posedge clk) disable iff (!rst_n) out_ctl.valid |-> out_beat_ok)
  else $error("kl_cnp_sched_props: output port beat out of sequence");

  cs_out_time: assert property (@(posedge clk) disable iff (!rst_n) out_first |-> out_on_time)
  else $error("kl_cnp_sched_props: output of edge %0d off its fixed time", out_ctl.edge_idx);

  cs_out_due: assert property (@(posedge clk) disable iff (!rst_n) due[end_ptr_q] |-> out_first)
  else $error("kl_cnp_sched_props: output missing at its fixed time");

  cs_row_done: assert property (@(posedge clk) disable iff (!rst_n)
      out_final |-> head.fwd_left == '0 && head.bwd_left == '0 && head.merge_left == '0)
  else $error("kl_cnp_sched_props: row left with ECN operations not run");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

bind kl_cnp_sched kl_cnp_sched_props #(.Cfg(Cfg), .Lead(Lead)) u_props (.*);
