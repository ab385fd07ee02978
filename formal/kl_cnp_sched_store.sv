// Row store lifetime checks of the check-node scheduler, bound into every kl_cnp_sched
module kl_cnp_sched_store
  import kl_pkg::*;
  import kl_cnp_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter int unsigned Lead = 32
) (
    input logic clk,
    input logic rst_n
);

  localparam int unsigned Ecn = Cfg.ecn_cycles;
  localparam int unsigned MinDc = Cfg.min_row_weight;
  localparam int unsigned MaxDc = Cfg.ems_max_row_weight;
  localparam int unsigned DcValues = 1 << RW_BITS;
  localparam int unsigned TimeBits = kl_cnp_time_bits(MinDc, MaxDc, Lead);
  localparam int unsigned PortBits = kl_cnp_port_bits(MinDc, MaxDc, Cfg.max_row_weight, Lead);

  typedef logic [TimeBits-1:0] time_t;
  typedef int unsigned age_by_dc_t[DcValues];
  typedef logic [STORE_BITS-1:0] store_t;

  typedef enum logic [1:0] {
    GO_BWD,
    GO_MERGE,
    GO_OUT,
    LIFE
  } age_kind_e;

  // Store ages (2 in the cycle after the accept) at which a unit takes up the row, and
  // the row's life, past which the reservation table may hand the store to a new row
  function automatic age_by_dc_t age_table(age_kind_e kind);
    age_by_dc_t ages;
    for (int unsigned dc = 0; dc < DcValues; dc++) begin
      ages[dc] = 0;
      if (dc >= MinDc && dc <= MaxDc) begin
        case (kind)
          GO_BWD:   ages[dc] = MSG_LEN * dc - 3 + Lead;
          GO_MERGE: ages[dc] = kl_cnp_merge_begin(Ecn, dc) - 3 + Lead;
          GO_OUT:   ages[dc] = kl_cnp_out_start(dc, dc - 1) - 1 + Lead;
          default:  ages[dc] = kl_cnp_life(dc);
        endcase
      end
    end
    return ages;
  endfunction

  localparam int unsigned FwdGo = 2 * MSG_LEN - 3 + Lead;
  localparam age_by_dc_t BwdGo = age_table(GO_BWD);
  localparam age_by_dc_t MergeGo = age_table(GO_MERGE);
  localparam age_by_dc_t OutGo = age_table(GO_OUT);
  localparam age_by_dc_t Life = age_table(LIFE);

  typedef enum logic [1:0] {
    IN_END,
    BWD_FIRST,
    MERGE_FIRST,
    OUT_FIRST
  } busy_kind_e;

  // Busy limits of a fit, and the weights whose first merge takes m_(dc-1) from the input
  function automatic age_by_dc_t busy_table(busy_kind_e kind);
    age_by_dc_t ages;
    for (int unsigned dc = 0; dc < DcValues; dc++) begin
      ages[dc] = 0;
      if (dc >= MinDc && dc <= MaxDc) begin
        case (kind)
          IN_END: ages[dc] = MSG_LEN * dc + Lead - 1;
          BWD_FIRST: ages[dc] = MSG_LEN * dc - 1 + Lead;
          MERGE_FIRST: ages[dc] = kl_cnp_merge_begin(Ecn, dc) - 1 + Lead;
          default: ages[dc] = kl_cnp_out_start(dc, dc - 1) + Lead;
        endcase
      end
    end
    return ages;
  endfunction

  function automatic logic [DcValues-1:0] merge_v_in();
    logic [DcValues-1:0] flags;
    flags = '0;
    for (int unsigned dc = MinDc; dc <= MaxDc; dc++) begin
      flags[dc] = kl_cnp_merge_begin(Ecn, dc) == MSG_LEN * dc;
    end
    return flags;
  endfunction

  localparam age_by_dc_t InEnd = busy_table(IN_END);
  localparam age_by_dc_t BwdFirst = busy_table(BWD_FIRST);
  localparam age_by_dc_t MergeFirst = busy_table(MERGE_FIRST);
  localparam age_by_dc_t OutFirst = busy_table(OUT_FIRST);
  localparam logic [DcValues-1:0] MergeVIn = merge_v_in();

  // Write ages of the words of a store, as the lanes see them
  function automatic int unsigned bwd_write_age(int unsigned index);
    return Lead + MSG_LEN * (index + 2);
  endfunction

  function automatic int unsigned merge_write_age(int unsigned index);
    return index == 0 ? Lead + MSG_LEN : FwdGo + Ecn * index + 3;
  endfunction

  function automatic store_t next_store(store_t store);
    return store == store_t'(ROW_STORES - 1) ? '0 : store + 1'b1;
  endfunction

  function automatic store_t prev_store(store_t store);
    return store == '0 ? store_t'(ROW_STORES - 1) : store - 1'b1;
  endfunction

  // row store and word of a RAM address
  typedef struct packed {
    logic ok;
    store_t store;
    logic [RW_BITS-1:0] index;
  } word_t;

  function automatic word_t bwd_word(logic [BWD_ADDR_BITS-1:0] addr);
    word_t word;
    word = '0;
    for (int store = 0; store < ROW_STORES; store++) begin
      for (int index = 0; index < BWD_SLOTS; index++) begin
        if (addr == kl_bwd_addr(store_t'(store), RW_BITS'(index))) begin
          word = '{ok: 1'b1, store: store_t'(store), index: RW_BITS'(index)};
        end
      end
    end
    return word;
  endfunction

  function automatic word_t merge_word(logic [MERGE_ADDR_BITS-1:0] addr);
    word_t word;
    word = '0;
    for (int store = 0; store < ROW_STORES; store++) begin
      for (int index = 0; index < MERGE_SLOTS; index++) begin
        if (addr == kl_merge_addr(store_t'(store), RW_BITS'(index))) begin
          word = '{ok: 1'b1, store: store_t'(store), index: RW_BITS'(index)};
        end
      end
    end
    return word;
  endfunction

  // scheduler state
  logic [STORE_SLOTS-1:0] valid;
  logic [STORE_SLOTS-1:0][RW_BITS-1:0] dc;
  time_t [STORE_SLOTS-1:0] age;
  store_t alloc_ptr;
  kl_cnp_in_cmd_t in_cmd;
  kl_cnp_cmd_t cmd;

  assign valid = kl_cnp_sched.store_valid;
  assign dc = kl_cnp_sched.store_dc;
  assign age = kl_cnp_sched.store_age;
  assign alloc_ptr = kl_cnp_sched.u_rsv.alloc_ptr_q;
  assign in_cmd = kl_cnp_sched.in_cmd_q;
  assign cmd = kl_cnp_sched.cmd_next;

  // A store access is in its row's life when the store holds a row with that word, at the age given
  function automatic logic held(store_t store, logic [RW_BITS-1:0] index, int unsigned at_age,
                                logic [STORE_SLOTS-1:0] valid_now,
                                logic [STORE_SLOTS-1:0][RW_BITS-1:0] dc_now,
                                time_t [STORE_SLOTS-1:0] age_now);
    return store < store_t'(ROW_STORES) && valid_now[store] && int'(index) + 3 <= int'(dc_now[store]) &&
        int'(age_now[store]) == int'(at_age) && at_age < Life[dc_now[store]] + Lead;
  endfunction

  // Backward RAM: m_(k+1) is written from the input and read by the backward unit
  word_t bwd_wr_word;
  word_t bwd_rd_word;
  logic  bwd_ok;
  assign bwd_wr_word = bwd_word(in_cmd.bwd_wr_addr);
  assign bwd_rd_word = bwd_word(cmd.bwd_rd_addr);

  always_comb begin
    int unsigned rd_dc;
    bwd_ok = 1'b1;
    if (in_cmd.bwd_wr) begin
      bwd_ok = bwd_wr_word.ok && held(bwd_wr_word.store, bwd_wr_word.index,
                                      bwd_write_age(int'(bwd_wr_word.index)), valid, dc, age);
    end
    if (cmd.bwd_rd) begin
      rd_dc = int'(dc[bwd_rd_word.store]);
      // the read takes place in the lanes one cycle on and must follow the write
      bwd_ok = bwd_ok && bwd_rd_word.ok && held(
        bwd_rd_word.store,
        bwd_rd_word.index,
        BwdGo[rd_dc] + 1 + Ecn * (rd_dc - 3 - int'(bwd_rd_word.index)),
        valid,
        dc,
        age
      ) && int'(age[bwd_rd_word.store]) + 1 > int'(bwd_write_age(
        int'(bwd_rd_word.index)
      ));
    end
  end

  // Merge RAM: f_0 is written from the input, f_1 on by the forward unit, and all are read by the merges
  word_t merge_in_word;
  word_t merge_fwd_word;
  word_t merge_rd_word;
  logic  merge_ok;
  assign merge_in_word  = merge_word(in_cmd.merge_wr_addr);
  assign merge_fwd_word = merge_word(cmd.merge_wr_addr);
  assign merge_rd_word  = merge_word(cmd.merge_rd_addr);

  always_comb begin
    int unsigned rd_dc;
    merge_ok = 1'b1;
    if (in_cmd.merge_wr) begin
      merge_ok = merge_in_word.ok && merge_in_word.index == '0 &&
          held(merge_in_word.store, '0, merge_write_age(0), valid, dc, age);
    end
    if (cmd.merge_wr) begin
      merge_ok = merge_ok && merge_fwd_word.ok && merge_fwd_word.index != '0 && held(
        merge_fwd_word.store,
        merge_fwd_word.index,
        merge_write_age(
          int'(merge_fwd_word.index)
        ) - 1,
        valid,
        dc,
        age
      );
    end
    if (cmd.merge_rd) begin
      rd_dc = int'(dc[merge_rd_word.store]);
      merge_ok = merge_ok && merge_rd_word.ok && held(
        merge_rd_word.store,
        merge_rd_word.index,
        MergeGo[rd_dc] + 1 + Ecn * (rd_dc - 3 - int'(merge_rd_word.index)),
        valid,
        dc,
        age
      ) && int'(age[merge_rd_word.store]) + 1 > int'(merge_write_age(
        int'(merge_rd_word.index)
      ));
    end
  end

  // Invariants for the induction

  // Reservation table: a fit is for a free store and free units, and the busy count of
  // the input follows the age of the latest row
  store_t latest;
  logic [DcValues-1:0] fits;
  logic [PortBits-1:0] in_busy;
  assign latest = prev_store(alloc_ptr);
  assign fits = kl_cnp_sched.u_rsv.fits_q;
  assign in_busy = kl_cnp_sched.u_rsv.in_busy_q;

  logic fits_ok;
  always_comb begin
    fits_ok = alloc_ptr < store_t'(ROW_STORES);
    for (int unsigned fit_dc = 0; fit_dc < DcValues; fit_dc++) begin
      if (fits[fit_dc]) begin
        fits_ok = fits_ok && fit_dc >= MinDc && fit_dc <= MaxDc && int'(in_busy) <= Lead &&
            int'(kl_cnp_sched.u_rsv.fwd_busy_q) <= 2 * MSG_LEN - 1 + Lead &&
            int'(kl_cnp_sched.u_rsv.bwd_busy_q) <= BwdFirst[fit_dc] &&
            int'(kl_cnp_sched.u_rsv.merge_busy_q) <= MergeFirst[fit_dc] &&
            int'(kl_cnp_sched.u_rsv.out_busy_q) <= OutFirst[fit_dc] &&
            (!valid[alloc_ptr] || (int'(age[alloc_ptr]) > Life[dc[alloc_ptr]] &&
                                   kl_cnp_sched.u_rsv.out_taken_q[alloc_ptr]));
      end
    end
    if (!valid[latest]) begin
      fits_ok = fits_ok && in_busy == '0;
    end else if (int'(age[latest]) < InEnd[dc[latest]] + 2) begin
      fits_ok = fits_ok && int'(in_busy) + int'(age[latest]) == InEnd[dc[latest]] + 2;
    end else begin
      fits_ok = fits_ok && in_busy == '0;
    end
  end

  // Stores and their start flags. A store that never held a row sits at the saturated age.
  logic flags_ok;
  always_comb begin
    flags_ok = 1'b1;
    for (int store = 0; store < STORE_SLOTS; store++) begin
      if (store >= ROW_STORES || !valid[store]) begin
        flags_ok = flags_ok && !valid[store] && dc[store] == '0 && age[store] == '1 &&
            !kl_cnp_sched.fwd_hit[store] && !kl_cnp_sched.bwd_hit[store] &&
            !kl_cnp_sched.merge_hit[store] && !kl_cnp_sched.out_hit[store];
      end else begin
        flags_ok = flags_ok && dc[store] >= RW_BITS'(MinDc) && dc[store] <= RW_BITS'(MaxDc) &&
            int'(age[store]) >= 2 &&
            kl_cnp_sched.fwd_hit[store] == (int'(age[store]) == FwdGo) &&
            kl_cnp_sched.bwd_hit[store] == (int'(age[store]) == BwdGo[dc[store]]) &&
            kl_cnp_sched.merge_hit[store] == (int'(age[store]) == MergeGo[dc[store]]) &&
            kl_cnp_sched.out_hit[store] == (int'(age[store]) == OutGo[dc[store]]);
      end
    end
  end

  // ECN sequencers: each is in step with the age of the row it works on
  function automatic logic unit_ok(
      logic active, store_t store, logic [RW_BITS-1:0] unit_dc, logic [RW_BITS-1:0] edge_idx,
      int unsigned phase, int unsigned go_age, logic ascending, logic [STORE_SLOTS-1:0] valid_now,
      logic [STORE_SLOTS-1:0][RW_BITS-1:0] dc_now, time_t [STORE_SLOTS-1:0] age_now);
    int unsigned step;
    if (!active) return 1'b1;
    step = ascending ? int'(edge_idx) - 1 : int'(unit_dc) - 2 - int'(edge_idx);
    return store < store_t'(ROW_STORES) && valid_now[store] && dc_now[store] == unit_dc &&
        edge_idx >= RW_BITS'(1) && int'(edge_idx) + 2 <= int'(unit_dc) && phase < Ecn &&
        int'(age_now[store]) == int'(go_age) + 1 + Ecn * int'(step) + int'(phase);
  endfunction

  logic units_ok;
  assign units_ok = unit_ok(
      kl_cnp_sched.fwd_q.active,
      kl_cnp_sched.fwd_q.store,
      kl_cnp_sched.fwd_q.dc,
      kl_cnp_sched.fwd_q.edge_idx,
      int'(kl_cnp_sched.fwd_q.phase),
      FwdGo,
      1'b1,
      valid,
      dc,
      age
  ) && unit_ok(
      kl_cnp_sched.bwd_q.active,
      kl_cnp_sched.bwd_q.store,
      kl_cnp_sched.bwd_q.dc,
      kl_cnp_sched.bwd_q.edge_idx,
      int'(kl_cnp_sched.bwd_q.phase),
      BwdGo[kl_cnp_sched.bwd_q.dc],
      1'b0,
      valid,
      dc,
      age
  ) && unit_ok(
      kl_cnp_sched.merge_q.active,
      kl_cnp_sched.merge_q.store,
      kl_cnp_sched.merge_q.dc,
      kl_cnp_sched.merge_q.edge_idx,
      int'(kl_cnp_sched.merge_q.phase),
      MergeGo[kl_cnp_sched.merge_q.dc],
      1'b0,
      valid,
      dc,
      age
  );

  // Result write-backs: each count runs out at the result's write age
  logic fwd_wb_ok;
  logic bwd_wb_ok;
  logic merge_wb_ok;
  always_comb begin
    store_t store;
    int unsigned wb_dc;
    int unsigned count;
    int unsigned edge_idx;

    store = kl_cnp_sched.fwd_wb_q.store;
    wb_dc = int'(dc[store]);
    count = int'(kl_cnp_sched.fwd_wb_q.count);
    edge_idx = int'(kl_cnp_sched.fwd_wb_q.edge_idx);
    fwd_wb_ok = count == 0 || (store < store_t'(ROW_STORES) && valid[store] && count <= Ecn &&
        edge_idx >= 1 && edge_idx + 3 <= wb_dc && int'(age[store]) + count == FwdGo + 3 + Ecn * edge_idx);

    store = kl_cnp_sched.bwd_wb_q.store;
    wb_dc = int'(dc[store]);
    count = int'(kl_cnp_sched.bwd_wb_q.count);
    bwd_wb_ok = count == 0 || (store < store_t'(ROW_STORES) && valid[store] &&
        kl_cnp_sched.bwd_wb_q.edge_idx == '0 && count <= Ecn + int'(MergeVIn[wb_dc]) &&
        int'(age[store]) + count == BwdGo[wb_dc] + 3 + Ecn * (wb_dc - 2) + int'(MergeVIn[wb_dc]));

    store = kl_cnp_sched.merge_wb_q.store;
    wb_dc = int'(dc[store]);
    count = int'(kl_cnp_sched.merge_wb_q.count);
    edge_idx = int'(kl_cnp_sched.merge_wb_q.edge_idx);
    merge_wb_ok = count == 0 || (store < store_t'(ROW_STORES) && valid[store] && count <= Ecn &&
        edge_idx >= 1 && edge_idx + 2 <= wb_dc &&
        int'(age[store]) + count == MergeGo[wb_dc] + 3 + Ecn * (wb_dc - 1 - edge_idx));
  end

  // Output sequencer. With a lead of more than 16 cycles the table may hand the store to
  // the next row while the last outputs are still being loaded, so the store can also
  // hold a younger row that was accepted once this one had passed its life.
  logic out_ok;
  always_comb begin
    store_t store;
    int unsigned out_dc;
    int unsigned row_age;
    store = kl_cnp_sched.out_q.store;
    out_dc = int'(kl_cnp_sched.out_q.dc);
    row_age = OutGo[out_dc] + MSG_LEN * (out_dc - 2 - int'(kl_cnp_sched.out_q.edge_idx)) + MSG_LEN + 1 -
        int'(kl_cnp_sched.out_q.wait_count);
    out_ok = !kl_cnp_sched.out_q.active || (store == kl_cnp_sched.out_ptr_q &&
        store < store_t'(ROW_STORES) && valid[store] && out_dc >= MinDc && out_dc <= MaxDc &&
        int'(kl_cnp_sched.out_q.edge_idx) + 2 <= out_dc &&
        int'(kl_cnp_sched.out_q.wait_count) >= 1 && int'(kl_cnp_sched.out_q.wait_count) <= MSG_LEN &&
        ((int'(dc[store]) == out_dc && int'(age[store]) == row_age) ||
         int'(age[store]) + Life[out_dc] <= row_age + 1));
    out_ok = out_ok && kl_cnp_sched.out_ptr_q < store_t'(ROW_STORES);
  end

  // Store registers: the tag and offset are written on the first input beat and read when a
  // unit takes up the row, and the output buffer entries are written by the result
  // write-backs and read by the output sequencer
  logic regs_ok;
  always_comb begin
    store_t store;
    regs_ok = 1'b1;
    store   = kl_cnp_sched.in_store;
    if (kl_cnp_sched.in_first) begin
      regs_ok = store < store_t'(ROW_STORES) && valid[store] && int'(age[store]) == Lead + 1;
    end
    store = kl_cnp_sched.fwd_target;
    if (kl_cnp_sched.fwd_go) regs_ok = regs_ok && int'(age[store]) == FwdGo;
    store = kl_cnp_sched.bwd_target;
    if (kl_cnp_sched.bwd_go) regs_ok = regs_ok && int'(age[store]) == BwdGo[dc[store]];
    store = kl_cnp_sched.merge_target;
    if (kl_cnp_sched.merge_go) regs_ok = regs_ok && int'(age[store]) == MergeGo[dc[store]];
    store = kl_cnp_sched.out_ptr_q;
    if (kl_cnp_sched.out_go) regs_ok = regs_ok && int'(age[store]) == OutGo[dc[store]];
    store = kl_cnp_sched.merge_wb_q.store;
    if (cmd.buf_wr_merge)
      regs_ok = regs_ok && merge_wb_ok && int'(kl_cnp_sched.merge_wb_q.count) == 1;
    store = kl_cnp_sched.bwd_wb_q.store;
    if (cmd.buf_wr_bwd) regs_ok = regs_ok && bwd_wb_ok && int'(kl_cnp_sched.bwd_wb_q.count) == 1;
    if (kl_cnp_sched.buf_release) regs_ok = regs_ok && kl_cnp_sched.out_q.active && out_ok;
  end

  // Input: the row on the port and a row that waits for its first beat sit in the stores
  // before the allocation pointer, in that order
  logic [Lead-1:0] in_delay;
  logic [Lead-1:0][RW_BITS-1:0] in_delay_dc;
  logic [RW_BITS+BEAT_BITS-1:0] in_count;
  logic [RW_BITS-1:0] in_dc;
  logic input_ok;
  assign in_delay = kl_cnp_sched.u_props.in_delay_q;
  assign in_delay_dc = kl_cnp_sched.u_props.in_delay_dc_q;
  assign in_count = kl_cnp_sched.u_props.in_count_q;
  assign in_dc = kl_cnp_sched.u_props.in_dc_q;

  always_comb begin
    store_t port_store;
    input_ok = (in_delay & (in_delay - 1'b1)) == '0;
    for (int delay = 0; delay < Lead; delay++) begin
      if (in_delay[delay]) begin
        input_ok = input_ok && valid[latest] && int'(age[latest]) == delay + 2 &&
            dc[latest] == in_delay_dc[delay] && int'(in_count) + delay + 1 <= Lead;
      end
    end
    port_store = in_delay != '0 ? prev_store(latest) : latest;
    if (in_count != '0) begin
      input_ok = input_ok && kl_cnp_sched.in_ptr_q == port_store && valid[port_store] &&
          dc[port_store] == in_dc && int'(in_count) < MSG_LEN * int'(in_dc) &&
          int'(age[port_store]) == Lead + 1 + MSG_LEN * int'(in_dc) - int'(in_count);
    end else if (in_delay != '0) begin
      input_ok = input_ok && kl_cnp_sched.in_ptr_q == latest;
    end else begin
      input_ok = input_ok && kl_cnp_sched.in_ptr_q == alloc_ptr;
    end
  end

  // The input and fit invariants follow EMS rows alone. In the simulator they are checked
  // only while no T-EMS row holds the input port, and the proofs take EMS rows alone.
  logic tems_latest_q;
  logic ems_input;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tems_latest_q <= 1'b0;
    end else if (kl_cnp_sched.accept) begin
      tems_latest_q <= kl_cnp_sched.rsv_kind == KL_CNP_TEMS;
    end
  end

  assign ems_input = kl_cnp_sched.in_kind_q == '0 && (!tems_latest_q || in_busy == '0);

`ifdef FORMAL
  cs_store_kinds :
  assert property (@(posedge clk) disable iff (!rst_n) kl_cnp_sched.in_kind_q == '0);
  cs_store_bwd :
  assert property (@(posedge clk) disable iff (!rst_n) bwd_ok);
  cs_store_merge :
  assert property (@(posedge clk) disable iff (!rst_n) merge_ok);
  cs_store_regs :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ok);
  cs_store_fits :
  assert property (@(posedge clk) disable iff (!rst_n) fits_ok);
  cs_store_flags :
  assert property (@(posedge clk) disable iff (!rst_n) flags_ok);
  cs_store_units :
  assert property (@(posedge clk) disable iff (!rst_n) units_ok);
  cs_store_writebacks :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_wb_ok && bwd_wb_ok && merge_wb_ok);
  cs_store_output :
  assert property (@(posedge clk) disable iff (!rst_n) out_ok);
  cs_store_input :
  assert property (@(posedge clk) disable iff (!rst_n) input_ok);
`else
  /* verilator lint_off SYNCASYNCNET */
  cs_store_bwd :
  assert property (@(posedge clk) disable iff (!rst_n) bwd_ok)
  else
    $error("kl_cnp_sched_store: backward RAM word accessed outside its row's write or read time");

  cs_store_merge :
  assert property (@(posedge clk) disable iff (!rst_n) merge_ok)
  else $error("kl_cnp_sched_store: merge RAM word accessed outside its row's write or read time");

  cs_store_regs :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ok)
  else $error("kl_cnp_sched_store: row store register accessed outside its row's time");

  cs_store_fits :
  assert property (@(posedge clk) disable iff (!rst_n) ems_input |-> fits_ok)
  else
    $error("kl_cnp_sched_store: fit without a free store, or input busy count off the latest row");

  cs_store_flags :
  assert property (@(posedge clk) disable iff (!rst_n) flags_ok)
  else $error("kl_cnp_sched_store: start flag of a row store out of step with its age");

  cs_store_units :
  assert property (@(posedge clk) disable iff (!rst_n) units_ok)
  else $error("kl_cnp_sched_store: ECN sequencer out of step with its row store");

  cs_store_writebacks :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_wb_ok && bwd_wb_ok && merge_wb_ok)
  else $error("kl_cnp_sched_store: result write-back out of step with its row store");

  cs_store_output :
  assert property (@(posedge clk) disable iff (!rst_n) out_ok)
  else $error("kl_cnp_sched_store: output sequencer out of step with its row store");

  cs_store_input :
  assert property (@(posedge clk) disable iff (!rst_n) ems_input |-> input_ok)
  else $error("kl_cnp_sched_store: input pointer out of step with the rows on the input");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

bind kl_cnp_sched kl_cnp_sched_store #(
    .Cfg (Cfg),
    .Lead(Lead)
) u_store (
    .clk  (clk),
    .rst_n(rst_n)
);
