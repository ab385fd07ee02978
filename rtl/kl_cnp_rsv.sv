// Reservation table of the check-node processors. An EMS row is accepted when a row store
// is free by its first input beat and the input, the three ECN units and the output port are
// each free from the row's first use of them. A T-EMS row needs the two ports and the T-EMS
// engine's own fit, and takes no store. Each store counts its EMS row's age, and a unit's hit
// flag marks the cycle in which its sequencer must take up the store's row.
module kl_cnp_rsv
  import kl_pkg::*;
  import kl_cnp_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter int unsigned Lead = 32,
    parameter int unsigned TimeBits = kl_cnp_time_bits(
        Cfg.min_row_weight, Cfg.ems_max_row_weight, Lead
    ),
    parameter int unsigned PortBits = kl_cnp_port_bits(
        Cfg.min_row_weight, Cfg.ems_max_row_weight, Cfg.max_row_weight, Lead
    )
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          rsv_valid,
    input  logic         [     RW_BITS-1:0]               rsv_dc,
    input  kl_cnp_kind_t                                  rsv_kind,
    output logic                                          rsv_ready,
    input  logic         [(1<<RW_BITS)-1:0]               tems_fits,
    input  logic                                          tems_room,
    input  logic                                          out_go,
    input  logic         [  STORE_BITS-1:0]               out_ptr,
    output logic         [ STORE_SLOTS-1:0]               store_valid,
    output logic         [ STORE_SLOTS-1:0][ RW_BITS-1:0] store_dc,
    output logic         [ STORE_SLOTS-1:0][TimeBits-1:0] store_age,
    output logic         [ STORE_SLOTS-1:0]               fwd_hit,
    output logic         [ STORE_SLOTS-1:0]               bwd_hit,
    output logic         [ STORE_SLOTS-1:0]               merge_hit,
    output logic         [ STORE_SLOTS-1:0]               out_hit
);

  localparam int unsigned Ecn = Cfg.ecn_cycles;
  localparam int unsigned MinDc = Cfg.min_row_weight;
  localparam int unsigned MaxDc = Cfg.ems_max_row_weight;
  localparam int unsigned TemsMaxDc = Cfg.max_row_weight;
  localparam int unsigned DcValues = 1 << RW_BITS;

  typedef logic [TimeBits-1:0] time_t;
  typedef time_t time_by_dc_t[DcValues];
  typedef logic [PortBits-1:0] port_time_t;
  typedef port_time_t port_by_dc_t[DcValues];
  typedef logic [STORE_BITS-1:0] store_t;

  typedef enum logic [2:0] {
    TIME_BWD_GO,
    TIME_MERGE_GO,
    TIME_OUT_GO,
    TIME_LIFE,
    TIME_BWD_FIRST,
    TIME_MERGE_FIRST
  } time_kind_e;

  typedef enum logic [2:0] {
    END_FWD,
    END_BWD,
    END_MERGE
  } end_kind_e;

  typedef enum logic [2:0] {
    PORT_IN_END,
    PORT_OUT_END,
    PORT_OUT_FIRST,
    PORT_TEMS_OUT_END,
    PORT_TEMS_OUT_FIRST
  } port_kind_e;

  /* verilator coverage_off */  // constant functions, evaluated at elaboration only
  // Ages that start a sequencer (its state then describes the read cycle one cycle on),
  // first cycles of use and life of a row
  function automatic time_by_dc_t time_table(time_kind_e kind);
    time_by_dc_t table_time;
    for (int unsigned dc = 0; dc < DcValues; dc++) begin
      table_time[dc] = '0;
      if (dc >= MinDc && dc <= MaxDc) begin
        case (kind)
          TIME_BWD_GO: table_time[dc] = time_t'(MSG_LEN * dc - 3 + Lead);
          TIME_MERGE_GO: table_time[dc] = time_t'(kl_cnp_merge_begin(Ecn, dc) - 3 + Lead);
          TIME_OUT_GO: table_time[dc] = time_t'(kl_cnp_out_start(dc, dc - 1) - 1 + Lead);
          TIME_LIFE: table_time[dc] = time_t'(kl_cnp_life(dc));
          TIME_BWD_FIRST: table_time[dc] = time_t'(MSG_LEN * dc - 1 + Lead);
          default: table_time[dc] = time_t'(kl_cnp_merge_begin(Ecn, dc) - 1 + Lead);
        endcase
      end
    end
    return table_time;
  endfunction

  // Busy time left after accepting a row, one cycle after the accept
  function automatic time_by_dc_t end_table(end_kind_e kind);
    time_by_dc_t table_end;
    for (int unsigned dc = 0; dc < DcValues; dc++) begin
      table_end[dc] = '0;
      if (dc >= MinDc && dc <= MaxDc) begin
        case (kind)
          END_FWD: table_end[dc] = time_t'(2 * MSG_LEN - 1 + Ecn * (dc - 2) + Lead - 1);
          END_BWD: table_end[dc] = time_t'(MSG_LEN * dc - 1 + Ecn * (dc - 2) + Lead - 1);
          default:
          table_end[dc] = time_t'(kl_cnp_merge_begin(Ecn, dc) - 1 + Ecn * (dc - 2) + Lead - 1);
        endcase
      end
    end
    return table_end;
  endfunction

  // Shared ports: busy time left after an accept, and the first output cycle of a new row
  function automatic port_by_dc_t port_table(port_kind_e kind);
    port_by_dc_t table_port;
    for (int unsigned dc = 0; dc < DcValues; dc++) begin
      logic ems_dc;
      logic tems_dc;
      ems_dc = dc >= MinDc && dc <= MaxDc;
      tems_dc = dc >= MinDc && dc <= TemsMaxDc;
      table_port[dc] = '0;
      case (kind)
        PORT_IN_END: if (tems_dc) table_port[dc] = port_time_t'(MSG_LEN * dc + Lead - 1);
        PORT_OUT_END: if (ems_dc) table_port[dc] = port_time_t'(kl_cnp_life(dc) + Lead - 1);
        PORT_OUT_FIRST:
        if (ems_dc) table_port[dc] = port_time_t'(kl_cnp_out_start(dc, dc - 1) + Lead);
        PORT_TEMS_OUT_END: if (tems_dc) table_port[dc] = port_time_t'(kl_tems_life(dc) + Lead - 1);
        default: if (tems_dc) table_port[dc] = port_time_t'(kl_tems_out_start(dc, 0) + Lead);
      endcase
    end
    return table_port;
  endfunction
  /* verilator coverage_on */

  localparam time_t FwdGoAge = time_t'(2 * MSG_LEN - 3 + Lead);
  localparam time_t FwdFirst = time_t'(2 * MSG_LEN - 1 + Lead);
  localparam time_by_dc_t BwdGoAge = time_table(TIME_BWD_GO);
  localparam time_by_dc_t MergeGoAge = time_table(TIME_MERGE_GO);
  localparam time_by_dc_t OutGoAge = time_table(TIME_OUT_GO);
  localparam time_by_dc_t Life = time_table(TIME_LIFE);
  localparam time_by_dc_t BwdFirst = time_table(TIME_BWD_FIRST);
  localparam time_by_dc_t MergeFirst = time_table(TIME_MERGE_FIRST);
  localparam time_by_dc_t FwdEnd = end_table(END_FWD);
  localparam time_by_dc_t BwdEnd = end_table(END_BWD);
  localparam time_by_dc_t MergeEnd = end_table(END_MERGE);
  localparam port_by_dc_t InEnd = port_table(PORT_IN_END);
  localparam port_by_dc_t OutEnd = port_table(PORT_OUT_END);
  localparam port_by_dc_t OutFirst = port_table(PORT_OUT_FIRST);
  localparam port_by_dc_t TemsOutEnd = port_table(PORT_TEMS_OUT_END);
  localparam port_by_dc_t TemsOutFirst = port_table(PORT_TEMS_OUT_FIRST);

  // Row stores, indexed by pointers that never reach the last of the 2^n entries
  logic [STORE_SLOTS-1:0] store_valid_q;
  logic [STORE_SLOTS-1:0] store_valid_d;
  logic [STORE_SLOTS-1:0] out_taken_q;
  logic [STORE_SLOTS-1:0] out_taken_d;
  logic [STORE_SLOTS-1:0][RW_BITS-1:0] store_dc_q;
  logic [STORE_SLOTS-1:0][RW_BITS-1:0] store_dc_d;
  time_t [STORE_SLOTS-1:0] age_q;
  time_t [STORE_SLOTS-1:0] age_d;
  store_t alloc_ptr_q;
  store_t alloc_ptr_d;

  // busy time left on each resource
  port_time_t in_busy_q;
  time_t fwd_busy_q;
  time_t bwd_busy_q;
  time_t merge_busy_q;
  port_time_t out_busy_q;
  port_time_t in_busy_d;
  time_t fwd_busy_d;
  time_t bwd_busy_d;
  time_t merge_busy_d;
  port_time_t out_busy_d;
  logic store_free_idle;
  logic ports_idle;

  // Ages at which each unit takes up a store's row, compared a cycle early
  logic [STORE_SLOTS-1:0] fwd_hit_d;
  logic [STORE_SLOTS-1:0] bwd_hit_d;
  logic [STORE_SLOTS-1:0] merge_hit_d;
  logic [STORE_SLOTS-1:0] out_hit_d;
  logic [STORE_SLOTS-1:0] fwd_hit_q;
  logic [STORE_SLOTS-1:0] bwd_hit_q;
  logic [STORE_SLOTS-1:0] merge_hit_q;
  logic [STORE_SLOTS-1:0] out_hit_q;
  logic [DcValues-1:0] fits_d;
  logic [DcValues-1:0] fits_q;
  logic [DcValues-1:0] tems_port_fits_d;
  logic [DcValues-1:0] tems_port_fits_q;
  logic accept;
  logic ems_accept;
  logic tems_accept;

  function automatic store_t store_after(store_t store);
    return store == store_t'(ROW_STORES - 1) ? '0 : store + 1'b1;
  endfunction

  function automatic time_t age_after(time_t age);
    return age == '1 ? age : age + 1'b1;
  endfunction

  function automatic time_t count_down(time_t count);
    return count == '0 ? '0 : count - 1'b1;
  endfunction

  function automatic port_time_t port_count_down(port_time_t count);
    return count == '0 ? '0 : count - 1'b1;
  endfunction

  // Whether a row of each kind and weight would fit is worked out a cycle ahead, so
  // rsv_ready is one lookup by rsv_dc. The T-EMS engine's own fit comes registered.
  assign rsv_ready = rsv_kind == KL_CNP_TEMS ? tems_port_fits_q[rsv_dc] && tems_fits[rsv_dc] :
      fits_q[rsv_dc];
  assign accept = rsv_valid && rsv_ready;
  assign ems_accept = accept && rsv_kind == KL_CNP_EMS;
  assign tems_accept = accept && rsv_kind == KL_CNP_TEMS;

  always_comb begin
    // both kinds book the ports, only EMS rows the ECN units
    in_busy_d = accept ? InEnd[rsv_dc] : port_count_down(in_busy_q);
    fwd_busy_d = ems_accept ? FwdEnd[rsv_dc] : count_down(fwd_busy_q);
    bwd_busy_d = ems_accept ? BwdEnd[rsv_dc] : count_down(bwd_busy_q);
    merge_busy_d = ems_accept ? MergeEnd[rsv_dc] : count_down(merge_busy_q);
    if (ems_accept) out_busy_d = OutEnd[rsv_dc];
    else if (tems_accept) out_busy_d = TemsOutEnd[rsv_dc];
    else out_busy_d = port_count_down(out_busy_q);

    // Ages count from 2 in the cycle after the accept, so an age of X + Lead means
    // that the next cycle is cycle X of the row.
    store_valid_d = store_valid_q;
    out_taken_d = out_taken_q;
    store_dc_d = store_dc_q;
    alloc_ptr_d = alloc_ptr_q;
    for (int store = 0; store < STORE_SLOTS; store++) begin
      age_d[store] = age_after(age_q[store]);
    end
    if (out_go) out_taken_d[out_ptr] = 1'b1;
    if (ems_accept) begin
      store_valid_d[alloc_ptr_q] = 1'b1;
      out_taken_d[alloc_ptr_q] = 1'b0;
      store_dc_d[alloc_ptr_q] = rsv_dc;
      age_d[alloc_ptr_q] = time_t'(2);
      alloc_ptr_d = store_after(alloc_ptr_q);
    end

    // A store taken by an accept restarts at an age below every start, and its old
    // row is past them, so the hits can ignore the accept. The age saturates, so that
    // a store left idle never reaches a start again, and it resets saturated, because
    // a store that counted up from reset would raise the forward flag of its first row
    // when taken one cycle before the forward start age.
    for (int store = 0; store < STORE_SLOTS; store++) begin
      fwd_hit_d[store]   = age_after(age_q[store]) == FwdGoAge;
      bwd_hit_d[store]   = age_after(age_q[store]) == BwdGoAge[store_dc_q[store]];
      merge_hit_d[store] = age_after(age_q[store]) == MergeGoAge[store_dc_q[store]];
      out_hit_d[store]   = age_after(age_q[store]) == OutGoAge[store_dc_q[store]];
    end

    // The input port stays busy for a whole row after an accept, so nothing fits in
    // the next cycle, and the fit is taken from the state as it is without an accept.
    store_free_idle = !store_valid_q[alloc_ptr_q] ||
        (age_q[alloc_ptr_q] >= Life[store_dc_q[alloc_ptr_q]] &&
         (out_taken_q[alloc_ptr_q] || (out_go && out_ptr == alloc_ptr_q)));
    ports_idle = !accept && port_count_down(in_busy_q) <= port_time_t'(Lead);
    for (int dc = 0; dc < DcValues; dc++) begin
      fits_d[dc] = ports_idle && dc >= MinDc && dc <= MaxDc && store_free_idle &&
          count_down(fwd_busy_q) <= FwdFirst && count_down(bwd_busy_q) <= BwdFirst[dc] &&
          count_down(merge_busy_q) <= MergeFirst[dc] && port_count_down(out_busy_q) <= OutFirst[dc];
      tems_port_fits_d[dc] = ports_idle && dc >= MinDc && dc <= TemsMaxDc && tems_room &&
          port_count_down(out_busy_q) <= TemsOutFirst[dc];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_busy_q        <= '0;
      fwd_busy_q       <= '0;
      bwd_busy_q       <= '0;
      merge_busy_q     <= '0;
      out_busy_q       <= '0;
      fits_q           <= '0;
      tems_port_fits_q <= '0;
      store_valid_q    <= '0;
      out_taken_q      <= '0;
      store_dc_q       <= '0;
      age_q            <= '1;
      alloc_ptr_q      <= '0;
      fwd_hit_q        <= '0;
      bwd_hit_q        <= '0;
      merge_hit_q      <= '0;
      out_hit_q        <= '0;
    end else begin
      in_busy_q        <= in_busy_d;
      fwd_busy_q       <= fwd_busy_d;
      bwd_busy_q       <= bwd_busy_d;
      merge_busy_q     <= merge_busy_d;
      out_busy_q       <= out_busy_d;
      fits_q           <= fits_d;
      tems_port_fits_q <= tems_port_fits_d;
      store_valid_q    <= store_valid_d;
      out_taken_q      <= out_taken_d;
      store_dc_q       <= store_dc_d;
      age_q            <= age_d;
      alloc_ptr_q      <= alloc_ptr_d;
      fwd_hit_q        <= fwd_hit_d;
      bwd_hit_q        <= bwd_hit_d;
      merge_hit_q      <= merge_hit_d;
      out_hit_q        <= out_hit_d;
    end
  end

  assign store_valid = store_valid_q;
  assign store_dc = store_dc_q;
  assign store_age = age_q;
  assign fwd_hit = fwd_hit_q;
  assign bwd_hit = bwd_hit_q;
  assign merge_hit = merge_hit_q;
  assign out_hit = out_hit_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  // The checks skip time zero, where a random start state can show a clock edge before the
  // testbench has lowered rst_n.
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    ems_accept |-> !store_valid_q[alloc_ptr_q] ||
      (age_q[alloc_ptr_q] > Life[store_dc_q[alloc_ptr_q]] && out_taken_q[alloc_ptr_q]))
  else $error("kl_cnp_rsv: reservation accepted without a free row store");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    ems_accept |-> rsv_dc >= RW_BITS'(MinDc) && rsv_dc <= RW_BITS'(MaxDc) &&
      in_busy_q <= port_time_t'(Lead) && fwd_busy_q <= FwdFirst &&
      bwd_busy_q <= BwdFirst[rsv_dc] && merge_busy_q <= MergeFirst[rsv_dc])
  else $error("kl_cnp_rsv: reservation accepted while a unit is busy at the row's times");

  // The output port is booked in admission order: a row's first output beat must come
  // after the last output beat of every row accepted before it, whatever their kinds.
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    accept |-> out_busy_q <= (rsv_kind == KL_CNP_TEMS ? TemsOutFirst[rsv_dc] : OutFirst[rsv_dc]))
  else $error("kl_cnp_rsv: output port booked twice");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    tems_accept |-> rsv_dc >= RW_BITS'(MinDc) && rsv_dc <= RW_BITS'(TemsMaxDc) &&
      in_busy_q <= port_time_t'(Lead) && tems_room)
  else $error("kl_cnp_rsv: T-EMS row accepted while the input port is busy at its times");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) alloc_ptr_q < store_t'(ROW_STORES))
  else $error("kl_cnp_rsv: allocation pointer past the last row store");

  // the hit flags are the age compares that the sequencers rely on
  for (genvar store = 0; store < ROW_STORES; store++) begin : g_store_checks
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      store_valid_q[store] && age_q[store] > time_t'(2) |->
        fwd_hit_q[store] == (age_q[store] == FwdGoAge) &&
        bwd_hit_q[store] == (age_q[store] == BwdGoAge[store_dc_q[store]]) &&
        merge_hit_q[store] == (age_q[store] == MergeGoAge[store_dc_q[store]]) &&
        out_hit_q[store] == (age_q[store] == OutGoAge[store_dc_q[store]]))
    else $error("kl_cnp_rsv: start flag of row store %0d out of step with its age", store);
  end

  // The latest admitted row, to check both ports against the output schedules of the
  // interface functions rather than against the table's own times
  typedef int unsigned check_by_row_t[2*DcValues];

  /* verilator coverage_off */  // constant functions, evaluated at elaboration only
  function automatic check_by_row_t check_table(int unsigned port);
    check_by_row_t cycles;
    for (int unsigned kind = 0; kind < 2; kind++) begin
      for (int unsigned dc = 0; dc < DcValues; dc++) begin
        logic tems;
        tems = kind == int'(KL_CNP_TEMS);
        cycles[kind*DcValues+dc] = 0;
        if (dc >= MinDc && dc <= (tems ? TemsMaxDc : MaxDc)) begin
          case (port)
            0: cycles[kind*DcValues+dc] = Lead + MSG_LEN * dc - 1;
            1:
            cycles[kind*DcValues+dc] = Lead +
                kl_kind_out_start(kl_cnp_kind_t'(kind), dc, tems ? 0 : dc - 1);
            default:
            cycles[kind*DcValues+dc] = Lead + MSG_LEN - 1 +
                kl_kind_out_start(kl_cnp_kind_t'(kind), dc, tems ? dc - 1 : 0);
          endcase
        end
      end
    end
    return cycles;
  endfunction
  /* verilator coverage_on */

  localparam check_by_row_t CheckInLast = check_table(0);
  localparam check_by_row_t CheckOutFirst = check_table(1);
  localparam check_by_row_t CheckOutLast = check_table(2);
  localparam int unsigned CheckAgeMax = 1 << 16;

  logic check_any_q;
  logic [RW_BITS:0] check_row_q;
  int unsigned check_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_any_q <= 1'b0;
      check_row_q <= '0;
      check_age_q <= 0;
    end else if (accept) begin
      check_any_q <= 1'b1;
      check_row_q <= {rsv_kind, rsv_dc};
      check_age_q <= 1;
    end else if (check_age_q < CheckAgeMax) begin
      check_age_q <= check_age_q + 1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    accept && check_any_q |-> check_age_q + Lead > CheckInLast[check_row_q])
  else $error("kl_cnp_rsv: input port booked while the previous row's input runs");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    accept && check_any_q |->
      check_age_q + CheckOutFirst[{rsv_kind, rsv_dc}] > CheckOutLast[check_row_q])
  else
    $error(
        "kl_cnp_rsv: first output of a %s row of weight %0d before the last of the row before",
        rsv_kind == KL_CNP_TEMS ? "T-EMS" : "EMS",
        rsv_dc
    );
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
