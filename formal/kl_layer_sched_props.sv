// Checks on the message and decision hazards of the pass scheduler, bound into every kl_layer_sched
module kl_layer_sched_props
  import kl_pkg::*;
  import kl_layer_pkg::*;
#(
    // slots and block rows followed, fewer in a reduced proof build
    parameter int unsigned Slots = DEC_SLOTS,
    parameter int unsigned Rows  = MAX_MB
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic         [DEC_SLOTS-1:0] slot_loaded,
    /* verilator lint_off UNUSEDSIGNAL */  // the checks need only part of the code and the pass
    input kl_slot_cfg_t [DEC_SLOTS-1:0] slot_cfg,
    input logic                         issue,
    input kl_pass_t                     issue_pass,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [DEC_SLOTS-1:0] syn_start,
    input logic         [DEC_SLOTS-1:0] syn_cancel,
    input logic         [DEC_SLOTS-1:0] syn_reading,
    input logic                         chk_fe_read,
    input logic                         chk_fe_read2,
    input kl_dslot_t                    chk_fe_slot,
    input logic         [ ROW_BITS-1:0] chk_fe_layer,
    input logic         [ ROW_BITS-1:0] chk_fe_layer2,
    input logic                         chk_be_read,
    input logic                         chk_be_read2,
    input kl_dslot_t                    chk_be_slot,
    input logic         [ ROW_BITS-1:0] chk_be_layer,
    input logic         [ ROW_BITS-1:0] chk_be_layer2,
    input logic                         chk_msg_write,
    input kl_dslot_t                    chk_msg_slot,
    input logic         [ ROW_BITS-1:0] chk_msg_layer,
    input logic                         chk_dec_write,
    input kl_dslot_t                    chk_dec_slot
);

  // a row can have the edges of every pass of two iterations in flight
  localparam int unsigned OwedBits = $clog2(2 * MAX_RW * WORDS_PER_COL + 1);
  localparam int unsigned DecBits = $clog2(KL_CFG.max_iter * MAX_NB * WORDS_PER_COL + 1);
  localparam int unsigned RowSlots = 1 << ROW_BITS;

  typedef logic [OwedBits-1:0] owed_t;
  typedef logic [DecBits-1:0] dec_count_t;

  // message writes owed per slot and block row
  // A pass owes one write per edge to its own row, and the writes of a row land in issue
  // order. The debts of the row's latest iteration are kept apart from older ones, because
  // a decision read may meet writes of the next iteration. A finished frame kills its
  // passes, which then write nothing, so the frame's debts are dropped with it.
  logic [DEC_SLOTS-1:0][ITER_BITS-1:0] iter_q;
  owed_t [DEC_SLOTS-1:0][RowSlots-1:0] owed_q;
  owed_t [DEC_SLOTS-1:0][RowSlots-1:0] owed_older_q;
  logic [DEC_SLOTS-1:0][RowSlots-1:0][ITER_BITS-1:0] row_iter_q;

  for (genvar slot = 0; slot < DEC_SLOTS; slot++) begin : g_owed
    logic issued;
    logic [ITER_BITS-1:0] pass_iter;

    // an iteration starts with the first pass of block row 0
    assign issued = issue && issue_pass.slot == DSLOT_BITS'(slot);
    assign pass_iter = iter_q[slot] + ITER_BITS'(issue_pass.layer == '0 && issue_pass.pass == '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        iter_q[slot] <= '0;
      end else if (slot_loaded[slot]) begin
        iter_q[slot] <= '0;
      end else if (issued) begin
        iter_q[slot] <= pass_iter;
      end
    end

    for (genvar row = 0; row < RowSlots; row++) begin : g_row
      if (slot < Slots && row < Rows) begin : g_kept
        logic  added;
        logic  landed;
        logic  newer;
        owed_t older;

        assign added = issued && issue_pass.layer == ROW_BITS'(row);
        assign landed = chk_msg_write && chk_msg_slot == DSLOT_BITS'(slot) &&
            chk_msg_layer == ROW_BITS'(row);
        assign newer = added && pass_iter != row_iter_q[slot][row];
        assign older = newer ? owed_older_q[slot][row] + owed_q[slot][row] : owed_older_q[slot][row];

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            owed_q[slot][row]       <= '0;
            owed_older_q[slot][row] <= '0;
            row_iter_q[slot][row]   <= '0;
          end else if (syn_cancel[slot] || slot_loaded[slot]) begin
            owed_q[slot][row]       <= '0;
            owed_older_q[slot][row] <= '0;
            row_iter_q[slot][row]   <= '0;
          end else begin
            if (newer) row_iter_q[slot][row] <= pass_iter;
            if (landed && older != '0) begin
              owed_older_q[slot][row] <= older - 1'b1;
              owed_q[slot][row] <= (newer ? '0 : owed_q[slot][row]) +
                  (added ? OwedBits'(issue_pass.dc) : '0);
            end else begin
              owed_older_q[slot][row] <= older;
              owed_q[slot][row] <= (newer ? '0 : owed_q[slot][row]) +
                  (added ? OwedBits'(issue_pass.dc) : '0) - OwedBits'(landed);
            end
          end
        end
      end else begin : g_unused
        assign owed_q[slot][row]       = '0;
        assign owed_older_q[slot][row] = '0;
        assign row_iter_q[slot][row]   = '0;
      end
    end
  end

  // reads and writes against the debts
  // A decision read comes long after the message read of its edge. By then the next
  // iteration's pass of the row it reads may owe writes, but not a pass of the reader's
  // own iteration or an older one.
  logic fe_clear;
  logic fe_clear2;
  logic be_clear;
  logic be_clear2;
  logic msg_owed;
  logic [ITER_BITS-1:0] be_next_iter;

  function automatic logic clear(owed_t owed, owed_t owed_older);
    return owed == '0 && owed_older == '0;
  endfunction

  assign fe_clear = clear(
      owed_q[chk_fe_slot][chk_fe_layer], owed_older_q[chk_fe_slot][chk_fe_layer]
  );
  assign fe_clear2 = clear(
      owed_q[chk_fe_slot][chk_fe_layer2], owed_older_q[chk_fe_slot][chk_fe_layer2]
  );
  assign be_next_iter = row_iter_q[chk_be_slot][chk_msg_layer] + 1'b1;
  assign be_clear = owed_older_q[chk_be_slot][chk_be_layer] == '0 &&
      (owed_q[chk_be_slot][chk_be_layer] == '0 || row_iter_q[chk_be_slot][chk_be_layer] == be_next_iter);
  assign be_clear2 = owed_older_q[chk_be_slot][chk_be_layer2] == '0 &&
      (owed_q[chk_be_slot][chk_be_layer2] == '0 || row_iter_q[chk_be_slot][chk_be_layer2] == be_next_iter);
  assign msg_owed = !clear(
      owed_q[chk_msg_slot][chk_msg_layer], owed_older_q[chk_msg_slot][chk_msg_layer]
  );

  // decisions written and syndrome passes started in each frame
  dec_count_t [DEC_SLOTS-1:0] decisions_q;
  dec_count_t [DEC_SLOTS-1:0] owed_decisions_q;
  logic [DEC_SLOTS-1:0] syn_complete;
  logic [DEC_SLOTS-1:0] dec_now;

  for (genvar slot = 0; slot < DEC_SLOTS; slot++) begin : g_decisions
    dec_count_t per_iteration;

    // every column has exactly one decision edge, written once per pass
    assign per_iteration = DecBits'(slot_cfg[slot].nb) * DecBits'(slot_cfg[slot].q);
    assign dec_now[slot] = chk_dec_write && chk_dec_slot == DSLOT_BITS'(slot);
    assign syn_complete[slot] = decisions_q[slot] + DecBits'(dec_now[slot]) ==
        owed_decisions_q[slot] + per_iteration;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        decisions_q[slot]      <= '0;
        owed_decisions_q[slot] <= '0;
      end else if (slot_loaded[slot]) begin
        decisions_q[slot]      <= '0;
        owed_decisions_q[slot] <= '0;
      end else begin
        decisions_q[slot] <= decisions_q[slot] + DecBits'(dec_now[slot]);
        if (syn_start[slot]) owed_decisions_q[slot] <= owed_decisions_q[slot] + per_iteration;
      end
    end
  end

`ifdef FORMAL
  ls_fe_read :
  assert property (@(posedge clk) disable iff (!rst_n) !chk_fe_read || fe_clear);
  ls_fe_read2 :
  assert property (@(posedge clk) disable iff (!rst_n) !chk_fe_read2 || fe_clear2);
  ls_be_read :
  assert property (@(posedge clk) disable iff (!rst_n) !chk_be_read || be_clear);
  ls_be_read2 :
  assert property (@(posedge clk) disable iff (!rst_n) !chk_be_read2 || be_clear2);
  ls_msg_write :
  assert property (@(posedge clk) disable iff (!rst_n) !chk_msg_write || msg_owed);
  ls_dec_syn :
  assert property (@(posedge clk) disable iff (!rst_n)
      !chk_dec_write || !syn_reading[chk_dec_slot]);
  ls_syn_start :
  assert property (@(posedge clk) disable iff (!rst_n) (syn_start & ~syn_complete) == '0);
`else
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  ls_fe_read :
  assert property (@(posedge clk) disable iff (!rst_n) chk_fe_read |-> fe_clear)
  else
    $error(
        "kl_layer_sched_props: slot %0d reads row %0d with %0d writes in flight",
        chk_fe_slot,
        chk_fe_layer,
        owed_q[chk_fe_slot][chk_fe_layer] + owed_older_q[chk_fe_slot][chk_fe_layer]
    );

  ls_fe_read2 :
  assert property (@(posedge clk) disable iff (!rst_n) chk_fe_read2 |-> fe_clear2)
  else
    $error(
        "kl_layer_sched_props: slot %0d reads row %0d with %0d writes in flight",
        chk_fe_slot,
        chk_fe_layer2,
        owed_q[chk_fe_slot][chk_fe_layer2] + owed_older_q[chk_fe_slot][chk_fe_layer2]
    );

  ls_be_read :
  assert property (@(posedge clk) disable iff (!rst_n) chk_be_read |-> be_clear)
  else
    $error(
        "kl_layer_sched_props: decision path of slot %0d reads row %0d with %0d writes of its iteration in flight",
        chk_be_slot,
        chk_be_layer,
        owed_q[chk_be_slot][chk_be_layer] + owed_older_q[chk_be_slot][chk_be_layer]
    );

  ls_be_read2 :
  assert property (@(posedge clk) disable iff (!rst_n) chk_be_read2 |-> be_clear2)
  else
    $error(
        "kl_layer_sched_props: decision path of slot %0d reads row %0d with %0d writes of its iteration in flight",
        chk_be_slot,
        chk_be_layer2,
        owed_q[chk_be_slot][chk_be_layer2] + owed_older_q[chk_be_slot][chk_be_layer2]
    );

  ls_msg_write :
  assert property (@(posedge clk) disable iff (!rst_n) chk_msg_write |-> msg_owed)
  else
    $error(
        "kl_layer_sched_props: message write to slot %0d row %0d that no live pass owes",
        chk_msg_slot,
        chk_msg_layer
    );

  ls_dec_syn :
  assert property (@(posedge clk) disable iff (!rst_n) chk_dec_write |-> !syn_reading[chk_dec_slot])
  else
    $error(
        "kl_layer_sched_props: decision write to slot %0d during its syndrome pass", chk_dec_slot
    );

  for (genvar slot = 0; slot < DEC_SLOTS; slot++) begin : g_check
    ls_syn_start :
    assert property (@(posedge clk) disable iff (!rst_n) syn_start[slot] |-> syn_complete[slot])
    else
      $error(
          "kl_layer_sched_props: syndrome of slot %0d started after %0d of %0d decisions",
          slot,
          decisions_q[slot] + DecBits'(dec_now[slot]),
          owed_decisions_q[slot] + DecBits'(slot_cfg[slot].nb) * DecBits'(slot_cfg[slot].q)
      );
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

// the proof harness binds its own copy with the rows of its build
`ifndef FORMAL
bind kl_layer_sched kl_layer_sched_props u_props (.*);
`endif
