// Proof checks on the T-EMS sequencer, bound into kl_tems_sched
module kl_tems_sched_props
  import kl_pkg::*;
  import kl_tems_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter int unsigned Lead = 32,
    localparam int unsigned MinDc = Cfg.min_row_weight,
    localparam int unsigned MaxDc = Cfg.max_row_weight,
    localparam int unsigned TimeBits = kl_tems_time_bits(MaxDc, Lead),
    localparam int unsigned CountBits = $clog2(MSG_LEN * MaxDc),
    localparam int unsigned StepBits = $clog2(SCAN_STEPS + SCAN_TAIL + 3)
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  accept,
    input logic                    [RW_BITS-1:0] accept_dc,
    input logic               [(1<<RW_BITS)-1:0] fits,
    input kl_tems_cmd_t                          cmd,
    input logic                   [TimeBits-1:0] input_busy_q,
    input logic                   [TimeBits-1:0] table_busy_q,
    input logic                   [TimeBits-1:0] scan_busy_q,
    input logic                   [TimeBits-1:0] out_busy_q,
    input logic                                  wait_valid_q,
    input logic                    [RW_BITS-1:0] wait_dc_q,
    input logic                   [TimeBits-1:0] wait_count_q,
    input logic                                  in_active_q,
    input logic                    [RW_BITS-1:0] in_dc_q,
    input logic                  [CountBits-1:0] in_count_q,
    input logic                                  scan_active_q,
    input logic                    [RW_BITS-1:0] scan_dc_q,
    input logic                   [StepBits-1:0] scan_step_q,
    input logic                                  out_active_q,
    input logic                    [RW_BITS-1:0] out_dc_q,
    input logic                  [CountBits-1:0] out_count_q
);

  localparam int unsigned DcValues = 1 << RW_BITS;
  // At most four rows are in flight at any lead the sequencer takes, which ts_slot checks
  localparam int unsigned Rows = 4;
  localparam int unsigned RowBits = $clog2(Rows);
  localparam int unsigned AgeBits = TimeBits + 1;
  localparam int unsigned CycleBits = AgeBits + 1;

  typedef logic [AgeBits-1:0] age_t;
  typedef logic signed [CycleBits-1:0] cycle_t;
  typedef cycle_t cycle_by_dc_t[DcValues];
  typedef cycle_t span_t[TEMS_SETS*DcValues];

  typedef struct packed {
    logic               alive;
    logic [RW_BITS-1:0] dc;
    age_t               age;
  } row_t;

  function automatic span_t span_table(logic last);
    span_t table_cycle;
    for (int unsigned set = 0; set < TEMS_SETS; set++) begin
      for (int unsigned dc = 0; dc < DcValues; dc++) begin
        table_cycle[set*DcValues+dc] = cycle_t'(last ? kl_tems_last(kl_tems_set_e'(set), dc)
            : kl_tems_first(kl_tems_set_e'(set), dc));
      end
    end
    return table_cycle;
  endfunction

  function automatic cycle_by_dc_t beats_table();
    cycle_by_dc_t beats;
    for (int unsigned dc = 0; dc < DcValues; dc++) begin
      beats[dc] = cycle_t'(MSG_LEN * dc);
    end
    return beats;
  endfunction

  localparam span_t First = span_table(1'b0);
  localparam span_t Last = span_table(1'b1);
  localparam cycle_by_dc_t Beats = beats_table();
  localparam cycle_t ScanSteps = cycle_t'(SCAN_STEPS);
  localparam cycle_t ScanCount = cycle_t'(RMW_CYCLES + SCAN_STEPS + SCAN_TAIL);

  function automatic cycle_t first_cycle(kl_tems_set_e set, logic [RW_BITS-1:0] dc);
    return First[{set, dc}];
  endfunction

  function automatic cycle_t last_cycle(kl_tems_set_e set, logic [RW_BITS-1:0] dc);
    return Last[{set, dc}];
  endfunction

  // A row's cycle in the command word, which runs one ahead of the lanes: the word shows
  // row cycle r when the row's age is Lead - 1 + r. The sequencer's counters are one further
  // ahead. A row is kept until its countdowns have run out.
  function automatic cycle_t row_cycle(row_t row);
    return cycle_t'(row.age) - cycle_t'(Lead) + cycle_t'(1);
  endfunction

  function automatic logic row_ended(row_t row);
    return row_cycle(row) == last_cycle(TEMS_SET_OUT, row.dc) + cycle_t'(2);
  endfunction

  function automatic logic in_span(row_t row, kl_tems_set_e set);
    cycle_t cycle;
    cycle = row_cycle(row);
    return row.alive && cycle >= first_cycle(set, row.dc) && cycle <= last_cycle(set, row.dc);
  endfunction

  // the command word that a row gives in its current cycle
  function automatic kl_tems_cmd_t row_cmd(row_t row);
    kl_tems_cmd_t word;
    cycle_t cycle;
    cycle_t scan;
    cycle_t out;
    word = '0;
    cycle = row_cycle(row);
    scan = cycle - Beats[row.dc] - cycle_t'(RMW_CYCLES - 1);
    out = scan - ScanCount + cycle_t'(1);
    if (row.alive) begin
      if (cycle >= 0 && cycle < Beats[row.dc]) begin
        word.in_valid = 1'b1;
        word.in_beat = cycle[BEAT_BITS-1:0];
        word.in_edge = kl_tems_edge_t'(cycle >>> BEAT_BITS);
        word.in_last = cycle == Beats[row.dc] - cycle_t'(1);
      end
      word.scan_load = scan == 0;
      if (scan >= 1 && scan <= ScanSteps) begin
        word.scan_swap = 1'b1;
        word.scan_dim = kl_tems_swap_dim(scan[GF_BITS-1:0]);
      end
      if (scan >= 2 && scan <= ScanSteps + cycle_t'(1)) begin
        word.scan_price = 1'b1;
        word.scan_eta1 = kl_tems_gray(GF_BITS'(scan - cycle_t'(1)));
      end
      word.out_load = out == -1;
      if (out >= 0 && out < Beats[row.dc]) begin
        word.out_valid = 1'b1;
        word.out_group = out[BEAT_BITS-1:0];
        word.out_edge = kl_tems_edge_t'(out >>> BEAT_BITS);
        word.out_last = out == Beats[row.dc] - cycle_t'(1);
      end
    end
    return word;
  endfunction

  // fields that hold a value only with their valid bit
  function automatic kl_tems_cmd_t masked(kl_tems_cmd_t word);
    kl_tems_cmd_t result;
    result = word;
    if (!word.in_valid) begin
      result.in_beat = '0;
      result.in_edge = '0;
    end
    if (!word.scan_swap) result.scan_dim = '0;
    if (!word.scan_price) result.scan_eta1 = '0;
    if (!word.out_valid) begin
      result.out_group = '0;
      result.out_edge = '0;
    end
    return result;
  endfunction

  // rows in accept order, the latest just before the write pointer
  row_t row_q[Rows];
  logic [RowBits-1:0] write_ptr_q;
  logic blocked_q;
  row_t latest;
  kl_tems_cmd_t expected;
  logic [TEMS_SETS-1:0] sets_ok;

  assign latest = row_q[RowBits'((int'(write_ptr_q) + Rows - 1) % Rows)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      blocked_q <= 1'b1;
      for (int row = 0; row < Rows; row++) begin
        row_q[row] <= '0;
      end
    end else begin
      blocked_q <= accept;
      for (int row = 0; row < Rows; row++) begin
        if (row_q[row].alive) begin
          if (row_ended(row_q[row])) begin
            row_q[row].alive <= 1'b0;
          end else begin
            row_q[row].age <= row_q[row].age + 1'b1;
          end
        end
      end
      if (accept) begin
        row_q[write_ptr_q] <= '{alive: 1'b1, dc: accept_dc, age: age_t'(1)};
        write_ptr_q <= RowBits'((int'(write_ptr_q) + 1) % Rows);
      end
    end
  end

  always_comb begin
    expected = '0;
    for (int row = 0; row < Rows; row++) begin
      expected = expected | row_cmd(row_q[row]);
    end
    for (int set = 0; set < TEMS_SETS; set++) begin
      logic held;
      held = 1'b0;
      sets_ok[set] = 1'b1;
      for (int row = 0; row < Rows; row++) begin
        if (in_span(row_q[row], kl_tems_set_e'(set))) begin
          if (held) sets_ok[set] = 1'b0;
          held = 1'b1;
        end
      end
    end
  end

  // A weight fits exactly when the latest row has left every set before the new row's
  // first cycle in it. Nothing fits in the cycle after an accept or after reset.
  logic [DcValues-1:0] fits_expected;

  always_comb begin
    for (int dc = 0; dc < DcValues; dc++) begin
      fits_expected[dc] = !blocked_q && dc >= MinDc && dc <= MaxDc;
      for (int set = 0; set < TEMS_SETS; set++) begin
        if (latest.alive && cycle_t'(latest.age) <= last_cycle(kl_tems_set_e'(set), latest.dc)
            - first_cycle(kl_tems_set_e'(set), RW_BITS'(dc))) begin
          fits_expected[dc] = 1'b0;
        end
      end
    end
  end

  // invariants that tie the sequencer's counters to the rows
  function automatic logic [TimeBits-1:0] busy_left(kl_tems_set_e set);
    cycle_t left;
    left = last_cycle(set, latest.dc) - row_cycle(latest) + cycle_t'(2);
    return latest.alive && left > 0 ? TimeBits'(left) : '0;
  endfunction

  logic counters_ok;

  always_comb begin
    logic wait_seen;
    logic in_seen;
    logic scan_seen;
    logic out_seen;
    counters_ok = input_busy_q == busy_left(TEMS_SET_INPUT)
        && table_busy_q == busy_left(TEMS_SET_TABLE) && scan_busy_q == busy_left(TEMS_SET_SCAN)
        && out_busy_q == busy_left(TEMS_SET_OUT) && (wait_valid_q || wait_count_q == '0);
    wait_seen = 1'b0;
    in_seen = 1'b0;
    scan_seen = 1'b0;
    out_seen = 1'b0;
    for (int row = 0; row < Rows; row++) begin
      cycle_t cycle;
      cycle_t scan;
      cycle_t out;
      cycle = row_cycle(row_q[row]) + cycle_t'(1);
      scan = cycle - Beats[row_q[row].dc] + cycle_t'(1);
      out = scan - ScanCount - cycle_t'(1);
      if (row_q[row].alive && cycle < 0) begin
        wait_seen = 1'b1;
        if (!wait_valid_q || wait_dc_q != row_q[row].dc || cycle_t'(wait_count_q) != -cycle - cycle_t'(1)) begin
          counters_ok = 1'b0;
        end
      end
      if (row_q[row].alive && cycle >= 0 && cycle < Beats[row_q[row].dc]) begin
        in_seen = 1'b1;
        if (!in_active_q || in_dc_q != row_q[row].dc || cycle_t'(in_count_q) != cycle) counters_ok = 1'b0;
      end
      if (row_q[row].alive && scan >= 1 && scan <= ScanCount) begin
        scan_seen = 1'b1;
        if (!scan_active_q || scan_dc_q != row_q[row].dc || cycle_t'(scan_step_q) != scan) begin
          counters_ok = 1'b0;
        end
      end
      if (row_q[row].alive && out >= 0 && out < Beats[row_q[row].dc]) begin
        out_seen = 1'b1;
        if (!out_active_q || out_dc_q != row_q[row].dc || cycle_t'(out_count_q) != out) counters_ok = 1'b0;
      end
    end
    if (wait_valid_q != wait_seen || in_active_q != in_seen || scan_active_q != scan_seen
        || out_active_q != out_seen) begin
      counters_ok = 1'b0;
    end
  end

  logic rows_ok;
  logic [Rows-1:0] spaced;

  for (genvar row = 0; row < Rows; row++) begin : g_spaced
    localparam int unsigned Next = (row + 1) % Rows;

    always_comb begin
      spaced[row] = row_q[Next].alive;
      for (int set = 0; set < TEMS_SETS; set++) begin
        if (cycle_t'(row_q[row].age) - cycle_t'(row_q[Next].age) <= last_cycle(kl_tems_set_e'(set),
            row_q[row].dc) - first_cycle(kl_tems_set_e'(set), row_q[Next].dc)) begin
          spaced[row] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    rows_ok = int'(write_ptr_q) < Rows;
    for (int row = 0; row < Rows; row++) begin
      if (row_q[row].alive && (row_q[row].dc < RW_BITS'(MinDc) || row_q[row].dc > RW_BITS'(MaxDc)
          || row_q[row].age == '0 || row_cycle(row_q[row]) > last_cycle(TEMS_SET_OUT, row_q[row].dc)
          + cycle_t'(2))) begin
        rows_ok = 1'b0;
      end
      // a row is older than the next one by more than the overlap of any set
      if (row_q[row].alive && int'(write_ptr_q) != (row + 1) % Rows && !spaced[row]) begin
        rows_ok = 1'b0;
      end
    end
  end

  env_accept: assume property (@(posedge clk) disable iff (!rst_n) !accept || fits[accept_dc]);

  ts_cmd: assert property (@(posedge clk) disable iff (!rst_n) masked(cmd) == expected);
  ts_sets: assert property (@(posedge clk) disable iff (!rst_n) sets_ok == '1);
  ts_fits: assert property (@(posedge clk) disable iff (!rst_n) fits == fits_expected);
  ts_slot: assert property (@(posedge clk) disable iff (!rst_n) !accept || !row_q[write_ptr_q].alive);

  tl_counters: assert property (@(posedge clk) disable iff (!rst_n) counters_ok);
  tl_rows: assert property (@(posedge clk) disable iff (!rst_n) rows_ok);

endmodule

bind kl_tems_sched kl_tems_sched_props #(.Cfg(Cfg), .Lead(Lead)) u_props (.*);
