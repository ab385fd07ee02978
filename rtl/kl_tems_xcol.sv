// Extra column of the T-EMS engine. The minima table is copied into a scan register whose
// entry x holds the minima of x XOR eta1 while the scan visits eta1, so entry 0 is the list
// of eta1 and entry eta that of eta1 XOR eta. The scan visits eta1 in Gray order, so the
// register moves by one swap of halves a step. A pricing lane serves two etas with the same
// top bit, one in the steps where eta1 has that bit clear and the other where it is set.
module kl_tems_xcol
  import kl_pkg::*;
  import kl_tems_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                          clk,
    input  logic                          rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // the extra column uses only its own fields of the command
    input  kl_tems_cmd_t                  cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kl_tems_table_t                table_next,
    input  kl_sym_t          [MAX_RW-1:0] in_z,
    input  kl_sym_t                       in_beta,
    output kl_tems_columns_t              columns,
    output kl_sym_t          [MAX_RW-1:0] z,
    output kl_sym_t                       beta
);

  localparam int unsigned Lanes = GF_SIZE / 2;

  // Unpacked, so that the swap and the lanes' taps index whole entries
  kl_tems_minima_t scan_q[GF_SIZE];
  kl_tems_minima_t swapped[GF_SIZE];
  kl_sym_t [MAX_RW-1:0] z_q;
  kl_sym_t beta_q;
  kl_sym_t scan_eta1_q;
  kl_sym_t next_eta1;
  logic busy_q;
  kl_sym_t price_low_q;
  kl_tems_price_t q_price[Lanes];
  kl_tems_price_t r_price[Lanes];

  // z and beta of the row, taken at its last input beat
  always_ff @(posedge clk) begin
    if (cmd.in_last) begin
      z_q <= in_z;
      beta_q <= in_beta;
    end
  end

  assign z = z_q;
  assign beta = beta_q;

  // scan register
  always_comb begin
    for (int entry = 0; entry < GF_SIZE; entry++) begin
      swapped[entry] = scan_q[kl_sym_t'(entry)^(kl_sym_t'(1)<<cmd.scan_dim)];
    end
  end

  always_ff @(posedge clk) begin
    if (cmd.scan_load) begin
      for (int entry = 0; entry < GF_SIZE; entry++) begin
        scan_q[entry] <= table_next[entry];
      end
    end else if (cmd.scan_swap) begin
      scan_q <= swapped;
    end
  end

  // eta1 of the register's contents, for the lanes' choices of the next step
  always_comb begin
    next_eta1 = scan_eta1_q;
    if (cmd.scan_load) begin
      next_eta1 = '0;
    end else if (cmd.scan_swap) begin
      next_eta1 = scan_eta1_q ^ (kl_sym_t'(1) << cmd.scan_dim);
    end
  end

  // The lanes and column states are held while no row is in the column. Idle engines sit in
  // every EMS run, and the hold saves their power and the simulator's time.
  always_ff @(posedge clk) begin
    if (busy_q) begin
      scan_eta1_q <= next_eta1;
      price_low_q <= cmd.scan_eta1;
    end
  end

  assign columns[0] = '0;

  // Lane 0 serves eta 1 alone, which has no other eta with its top bit. Lane n from 1 on has
  // the top bit 2h, with h the highest power of two not above n, and serves the low eta n + h
  // and the high eta n + 2h. Eta 1 is priced in both halves of the scan but takes only the
  // steps with eta1 even.
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    localparam int unsigned Half = lane == 0 ? 0 : 1 << ($clog2(lane + 1) - 1);
    localparam int unsigned Low = lane == 0 ? 1 : lane + Half;
    localparam int unsigned High = lane == 0 ? 1 : lane + 2 * Half;
    localparam kl_sym_t TopBit = lane == 0 ? kl_sym_t'(1) : kl_sym_t'(2 * Half);

    logic priced_high;

    // The lane's top bit is a constant port rather than a parameter, so the lanes stay
    // one module for simulators that build a copy of the code per parameter value.
    kl_tems_lane u_lane (
        .clk           (clk),
        .top_bit       (TopBit),
        .enable        (busy_q),
        .price         (cmd.scan_price),
        .next_eta1     (next_eta1),
        .low_e1        (columns[Low].e1),
        .high_e1       (columns[High].e1),
        .list1         (scan_q[0]),
        .low_list      (scan_q[Low]),
        .high_list     (scan_q[High]),
        .next_list1    (swapped[0]),
        .next_low_list (swapped[Low]),
        .next_high_list(swapped[High]),
        .q_price       (q_price[lane]),
        .r_price       (r_price[lane])
    );

    assign priced_high = (price_low_q & TopBit) != '0;

    kl_tems_eta u_low (
        .clk    (clk),
        .load   (cmd.scan_load),
        .own    (table_next[Low]),
        .take   (busy_q && !priced_high),
        .low    (price_low_q),
        .q_price(q_price[lane]),
        .r_price(r_price[lane]),
        .column (columns[Low])
    );

    // For the high eta, a is eta1 XOR eta and its list is list 2, so the path is turned
    // around. The step with eta1 = eta would be the pair {0, eta}, which is not a pair.
    if (lane != 0) begin : g_high
      kl_tems_price_t q_turned;
      kl_tems_price_t r_turned;

      assign q_turned.key  = q_price[lane].key;
      assign q_turned.path = {q_price[lane].path[0], q_price[lane].path[1]};
      assign r_turned.key  = r_price[lane].key;
      assign r_turned.path = {r_price[lane].path[0], r_price[lane].path[1]};

      kl_tems_eta u_high (
          .clk    (clk),
          .load   (cmd.scan_load),
          .own    (table_next[High]),
          .take   (busy_q && priced_high && price_low_q != kl_sym_t'(High)),
          .low    (price_low_q ^ kl_sym_t'(High)),
          .q_price(q_turned),
          .r_price(r_turned),
          .column (columns[High])
      );
    end
  end

  // The set is taken from the last input beat to the handover to the output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (cmd.in_last) begin
      busy_q <= 1'b1;
    end else if (cmd.out_load) begin
      busy_q <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  // The checks skip time zero, where a random start state can show a clock edge before the
  // testbench has lowered rst_n.
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cmd.in_last |-> !busy_q || cmd.out_load)
  else $error("kl_tems_xcol: a row took the extra column while the previous row still used it");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    cmd.scan_load || cmd.scan_swap || cmd.scan_price || cmd.out_load |-> busy_q)
  else $error("kl_tems_xcol: extra column step without a row");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cmd.scan_price |-> scan_eta1_q == cmd.scan_eta1)
  else $error("kl_tems_xcol: the scan register does not hold the priced eta1");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
