// Sequencer of the T-EMS engines of all lanes. It keeps one countdown per register set to
// the last cycle in which the latest row uses it, and from these says a cycle ahead which
// row weights would fit. An accepted row then runs through an input, a scan and an output
// counter, so three rows can overlap, and the counters run two cycles ahead of the lanes.
module kl_tems_sched
  import kl_pkg::*;
  import kl_tems_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter int unsigned Lead = 32
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            accept,
    input  logic         [     RW_BITS-1:0] accept_dc,
    output logic         [(1<<RW_BITS)-1:0] fits,
    output kl_tems_cmd_t                    cmd
);

  localparam int unsigned MinDc = Cfg.min_row_weight;
  localparam int unsigned MaxDc = Cfg.max_row_weight;
  localparam int unsigned DcValues = 1 << RW_BITS;
  localparam int unsigned TimeBits = kl_tems_time_bits(MaxDc, Lead);
  localparam int unsigned CountBits = $clog2(MSG_LEN * MaxDc);
  localparam int unsigned StepBits = $clog2(SCAN_STEPS + SCAN_TAIL + 3);

  // Scan counter values, the counter being 1 in the cycle after the last input beat
  localparam int unsigned ScanLoadStep = RMW_CYCLES;
  localparam int unsigned ScanSwapFirst = ScanLoadStep + 1;
  localparam int unsigned ScanPriceFirst = ScanLoadStep + 2;
  localparam int unsigned ScanOutLoad = ScanLoadStep + SCAN_STEPS + SCAN_TAIL;

  typedef logic [TimeBits-1:0] time_t;
  typedef time_t time_by_dc_t[DcValues];
  typedef logic [CountBits-1:0] count_t;
  typedef logic [StepBits-1:0] step_t;

  /* verilator coverage_off */  // constant functions, evaluated at elaboration only
  function automatic time_by_dc_t use_table(kl_tems_set_e set, logic last);
    time_by_dc_t table_time;
    for (int unsigned dc = 0; dc < DcValues; dc++) begin
      table_time[dc] = '0;
      if (dc >= MinDc && dc <= MaxDc) begin
        table_time[dc] = time_t'(Lead + (last ? kl_tems_last(set, dc) : kl_tems_first(set, dc)));
      end
    end
    return table_time;
  endfunction

  function automatic count_t last_count(int unsigned dc);
    return count_t'(MSG_LEN * dc - 1);
  endfunction
  /* verilator coverage_on */

  localparam time_by_dc_t InputFirst = use_table(TEMS_SET_INPUT, 1'b0);
  localparam time_by_dc_t TableFirst = use_table(TEMS_SET_TABLE, 1'b0);
  localparam time_by_dc_t ScanFirst = use_table(TEMS_SET_SCAN, 1'b0);
  localparam time_by_dc_t OutFirst = use_table(TEMS_SET_OUT, 1'b0);
  localparam time_by_dc_t InputLast = use_table(TEMS_SET_INPUT, 1'b1);
  localparam time_by_dc_t TableLast = use_table(TEMS_SET_TABLE, 1'b1);
  localparam time_by_dc_t ScanLast = use_table(TEMS_SET_SCAN, 1'b1);
  localparam time_by_dc_t OutLast = use_table(TEMS_SET_OUT, 1'b1);

  if (MinDc < 3 || MaxDc > MAX_RW || MaxDc >= DcValues) begin : g_weight_check
    $error("kl_tems_sched: row weights must lie in 3 to MAX_RW");
  end

  // A row waits for its first beat in one register, so the next accept must come later
  if (Lead < CMD_AHEAD + 2 || Lead > MSG_LEN * MinDc) begin : g_lead_check
    $error("kl_tems_sched: the lead must lie in 4 to 16 times the lowest row weight");
  end

  time_t input_busy_q;
  time_t table_busy_q;
  time_t scan_busy_q;
  time_t out_busy_q;
  logic [DcValues-1:0] fits_d;
  logic [DcValues-1:0] fits_q;

  logic wait_valid_q;
  logic [RW_BITS-1:0] wait_dc_q;
  time_t wait_count_q;
  logic start;

  logic in_active_q;
  logic [RW_BITS-1:0] in_dc_q;
  count_t in_count_q;
  logic in_last;

  logic scan_active_q;
  logic [RW_BITS-1:0] scan_dc_q;
  step_t scan_step_q;
  logic scan_done;

  logic out_active_q;
  logic [RW_BITS-1:0] out_dc_q;
  count_t out_count_q;
  logic out_last;

  kl_tems_cmd_t cmd_d;
  kl_tems_cmd_t cmd_q;

  function automatic time_t count_down(time_t count);
    return count == '0 ? '0 : count - 1'b1;
  endfunction

  // Which row weights fit, worked out a cycle ahead. After an accept the input is busy
  // for a whole row, so nothing fits in the next cycle.
  always_comb begin
    for (int dc = 0; dc < DcValues; dc++) begin
      fits_d[dc] = !accept && dc >= MinDc && dc <= MaxDc && count_down(input_busy_q) <=
          InputFirst[dc] && count_down(table_busy_q) <= TableFirst[dc] &&
          count_down(scan_busy_q) <= ScanFirst[dc] && count_down(out_busy_q) <= OutFirst[dc];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_busy_q <= '0;
      table_busy_q <= '0;
      scan_busy_q  <= '0;
      out_busy_q   <= '0;
      fits_q       <= '0;
    end else begin
      input_busy_q <= accept ? InputLast[accept_dc] : count_down(input_busy_q);
      table_busy_q <= accept ? TableLast[accept_dc] : count_down(table_busy_q);
      scan_busy_q  <= accept ? ScanLast[accept_dc] : count_down(scan_busy_q);
      out_busy_q   <= accept ? OutLast[accept_dc] : count_down(out_busy_q);
      fits_q       <= fits_d;
    end
  end

  assign fits  = fits_q;

  // Wait for the first beat. The counters below run CMD_AHEAD cycles ahead of the lanes.
  assign start = wait_valid_q && wait_count_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q <= 1'b0;
      wait_dc_q    <= '0;
      wait_count_q <= '0;
    end else if (accept) begin
      wait_valid_q <= 1'b1;
      wait_dc_q    <= accept_dc;
      wait_count_q <= time_t'(Lead - CMD_AHEAD - 2);
    end else if (start) begin
      wait_valid_q <= 1'b0;
    end else begin
      wait_count_q <= count_down(wait_count_q);
    end
  end

  // input phase
  assign in_last = in_active_q && in_count_q == last_count(32'(in_dc_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_active_q <= 1'b0;
      in_dc_q     <= '0;
      in_count_q  <= '0;
    end else if (start) begin
      in_active_q <= 1'b1;
      in_dc_q     <= wait_dc_q;
      in_count_q  <= '0;
    end else if (in_last) begin
      in_active_q <= 1'b0;
    end else if (in_active_q) begin
      in_count_q <= in_count_q + 1'b1;
    end
  end

  // extra column, counting from the last input beat
  assign scan_done = scan_active_q && scan_step_q == step_t'(ScanOutLoad);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active_q <= 1'b0;
      scan_dc_q     <= '0;
      scan_step_q   <= '0;
    end else if (in_last) begin
      scan_active_q <= 1'b1;
      scan_dc_q     <= in_dc_q;
      scan_step_q   <= step_t'(1);
    end else if (scan_done) begin
      scan_active_q <= 1'b0;
    end else if (scan_active_q) begin
      scan_step_q <= scan_step_q + 1'b1;
    end
  end

  // output phase, from the first read of edge 0
  assign out_last = out_active_q && out_count_q == last_count(32'(out_dc_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_active_q <= 1'b0;
      out_dc_q     <= '0;
      out_count_q  <= '0;
    end else if (scan_done) begin
      out_active_q <= 1'b1;
      out_dc_q     <= scan_dc_q;
      out_count_q  <= '0;
    end else if (out_last) begin
      out_active_q <= 1'b0;
    end else if (out_active_q) begin
      out_count_q <= out_count_q + 1'b1;
    end
  end

  // command word
  always_comb begin
    logic [GF_BITS-1:0] swap_step;
    logic [GF_BITS-1:0] price_step;
    swap_step = GF_BITS'(scan_step_q - step_t'(ScanLoadStep));
    price_step = GF_BITS'(scan_step_q - step_t'(ScanSwapFirst));
    cmd_d = '0;

    cmd_d.in_valid = in_active_q;
    cmd_d.in_beat = in_count_q[BEAT_BITS-1:0];
    cmd_d.in_edge = kl_tems_edge_t'(in_count_q >> BEAT_BITS);
    cmd_d.in_last = in_last;

    cmd_d.scan_load = scan_active_q && scan_step_q == step_t'(ScanLoadStep);
    cmd_d.scan_swap = scan_active_q && scan_step_q >= step_t'(ScanSwapFirst) &&
        scan_step_q < step_t'(ScanSwapFirst + SCAN_STEPS);
    cmd_d.scan_dim = kl_tems_swap_dim(swap_step);
    cmd_d.scan_price = scan_active_q && scan_step_q >= step_t'(ScanPriceFirst) &&
        scan_step_q < step_t'(ScanPriceFirst + SCAN_STEPS);
    cmd_d.scan_eta1 = kl_tems_gray(price_step);
    cmd_d.out_load = scan_done;

    cmd_d.out_valid = out_active_q;
    cmd_d.out_edge = kl_tems_edge_t'(out_count_q >> BEAT_BITS);
    cmd_d.out_group = out_count_q[BEAT_BITS-1:0];
    cmd_d.out_last = out_last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else begin
      cmd_q <= cmd_d;
    end
  end

  assign cmd = cmd_q;

`ifndef SYNTHESIS
  // age of the latest row and the scan step, for the checks below
  localparam int unsigned CheckAgeMax = 1 << 16;

  int unsigned check_age_q;
  logic [RW_BITS-1:0] check_dc_q;
  logic check_any_q;
  logic check_blocked_q;
  int unsigned check_step_q;
  logic [DcValues-1:0] check_fits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_age_q <= 0;
      check_dc_q <= '0;
      check_any_q <= 1'b0;
      check_blocked_q <= 1'b1;
      check_step_q <= CheckAgeMax;
    end else begin
      check_blocked_q <= accept;
      if (accept) begin
        check_age_q <= 1;
        check_dc_q  <= accept_dc;
        check_any_q <= 1'b1;
      end else if (check_age_q < CheckAgeMax) begin
        check_age_q <= check_age_q + 1;
      end
      if (cmd.scan_load) begin
        check_step_q <= 1;
      end else if (check_step_q < CheckAgeMax) begin
        check_step_q <= check_step_q + 1;
      end
    end
  end

  // A weight fits exactly when the latest row has left every set before the new row's
  // first cycle in it. Nothing fits in the cycle after an accept or after reset.
  always_comb begin
    for (int dc = 0; dc < DcValues; dc++) begin
      check_fits[dc] = !check_blocked_q && dc >= MinDc && dc <= MaxDc;
      if (check_any_q && (check_age_q + 32'(InputFirst[dc]) <= 32'(InputLast[check_dc_q])
          || check_age_q + 32'(TableFirst[dc]) <= 32'(TableLast[check_dc_q])
          || check_age_q + 32'(ScanFirst[dc]) <= 32'(ScanLast[check_dc_q])
          || check_age_q + 32'(OutFirst[dc]) <= 32'(OutLast[check_dc_q]))) begin
        check_fits[dc] = 1'b0;
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  // The checks skip time zero, where a random start state can show a clock edge before the
  // testbench has lowered rst_n.
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) accept |-> fits_q[accept_dc])
  else $error("kl_tems_sched: row of weight %0d accepted while it does not fit", accept_dc);

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) accept |-> !wait_valid_q)
  else $error("kl_tems_sched: row accepted while another waits for its first beat");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) start |-> !in_active_q || in_last)
  else $error("kl_tems_sched: row started while the previous row's input runs");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) in_last |-> !scan_active_q || scan_done)
  else $error("kl_tems_sched: extra column taken while the previous row still uses it");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) scan_done |-> !out_active_q || out_last)
  else $error("kl_tems_sched: output taken while the previous row still uses it");

  // register sets and fits
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) accept |-> check_fits[accept_dc])
  else
    $error(
        "kl_tems_sched: row of weight %0d accepted into a set that the previous row holds",
        accept_dc
    );

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) fits_q == check_fits)
  else $error("kl_tems_sched: fits %h where the sets give %h", fits_q, check_fits);

  // fixed command times of every row
  for (genvar dc = MinDc; dc <= MaxDc; dc++) begin : g_row_check
    localparam logic [RW_BITS+BEAT_BITS-1:0] LastIndex = (RW_BITS + BEAT_BITS)'(MSG_LEN * dc - 1);

    assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      accept && accept_dc == RW_BITS'(dc) |-> ##(Lead - 1)
        cmd.in_valid && {cmd.in_edge, cmd.in_beat} == '0 ##(MSG_LEN * dc - 1)
        cmd.in_valid && cmd.in_last && {cmd.in_edge, cmd.in_beat} == LastIndex ##RMW_CYCLES
        cmd.scan_load ##(SCAN_STEPS + SCAN_TAIL)
        cmd.out_load ##1
        cmd.out_valid && {cmd.out_edge, cmd.out_group} == '0 ##(MSG_LEN * dc - 1)
        cmd.out_valid && cmd.out_last && {cmd.out_edge, cmd.out_group} == LastIndex)
    else $error("kl_tems_sched: row of weight %0d off its command times", dc);
  end

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    cmd.in_valid && {cmd.in_edge, cmd.in_beat} == '0 |-> check_any_q && check_age_q == Lead - 1)
  else $error("kl_tems_sched: input of a row that was not accepted");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    cmd.in_valid && !cmd.in_last |=> cmd.in_valid
      && {cmd.in_edge, cmd.in_beat} == $past(
      {cmd.in_edge, cmd.in_beat}
  ) + 1'b1)
  else $error("kl_tems_sched: input beat out of sequence");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cmd.scan_load |-> $past(
      cmd.in_valid && cmd.in_last, RMW_CYCLES
  ))
  else $error("kl_tems_sched: minima table handed over away from a row's last write");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    cmd.out_load |-> check_step_q == SCAN_STEPS + SCAN_TAIL)
  else $error("kl_tems_sched: output set loaded away from the end of a scan");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    cmd.scan_swap == (check_step_q <= SCAN_STEPS)
      && cmd.scan_price == (check_step_q >= 2 && check_step_q <= SCAN_STEPS + 1)
      && (!cmd.scan_swap || cmd.scan_dim == kl_tems_swap_dim(
      GF_BITS'(check_step_q)
  )) && (!cmd.scan_price || cmd.scan_eta1 == kl_tems_gray(
      GF_BITS'(check_step_q - 1)
  )))
  else $error("kl_tems_sched: scan step %0d out of order", check_step_q);

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    cmd.out_valid && {cmd.out_edge, cmd.out_group} == '0 |-> $past(
      cmd.out_load
  ))
  else $error("kl_tems_sched: output of a row that was not loaded");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    cmd.out_valid && !cmd.out_last |=> cmd.out_valid
      && {cmd.out_edge, cmd.out_group} == $past(
      {cmd.out_edge, cmd.out_group}
  ) + 1'b1)
  else $error("kl_tems_sched: output read out of sequence");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
