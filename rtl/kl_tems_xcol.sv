// Extra column of the T-EMS engine. The minima table is copied into a scan register whose
// entry x holds the minima of x XOR eta1 while the scan visits eta1, so entry 0 is the list
// of eta1 and entry eta that of eta1 XOR eta. The scan visits eta1 in Gray order, so the
// register moves by one swap of halves a step, and each of the 63 lanes keeps Q and R of its eta.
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

  // Unpacked, so that the swap and the lanes' taps index whole entries
  kl_tems_minima_t scan_q[GF_SIZE];
  kl_tems_minima_t swapped[GF_SIZE];
  kl_sym_t [MAX_RW-1:0] z_q;
  kl_sym_t beta_q;
  logic busy_q;
  kl_sym_t price_low_q;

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

  always_ff @(posedge clk) begin
    price_low_q <= cmd.scan_eta1;
  end

  assign columns[0] = '0;

  for (genvar eta = 1; eta < GF_SIZE; eta++) begin : g_lane
    // The lane's eta is a constant port rather than a parameter, so the 63 lanes stay
    // one module for simulators that build a copy of the code per parameter value.
    kl_tems_lane u_lane (
        .clk       (clk),
        .top_bit   (kl_sym_t'(1) << ($clog2(eta + 1) - 1)),
        .load      (cmd.scan_load),
        .own       (table_next[eta]),
        .price     (cmd.scan_price),
        .eta1      (cmd.scan_eta1),
        .price_low (price_low_q),
        .list1     (scan_q[0]),
        .list2     (scan_q[eta]),
        .next_list1(swapped[0]),
        .next_list2(swapped[eta]),
        .column    (columns[eta])
    );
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
  assert property (@(posedge clk) disable iff (!rst_n) cmd.in_last |-> !busy_q || cmd.out_load)
  else $error("kl_tems_xcol: a row took the extra column while the previous row still used it");

  assert property (@(posedge clk) disable iff (!rst_n)
    cmd.scan_load || cmd.scan_swap || cmd.scan_price || cmd.out_load |-> busy_q)
  else $error("kl_tems_xcol: extra column step without a row");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
