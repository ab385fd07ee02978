// The 16 check-node processors, one per lane, and the scheduler that reserves them
// and drives all lanes with one command word per cycle. A reserved row's outputs leave
// at the fixed times of its kind, counted from the row's first input beat.
module kl_cnp
  import kl_pkg::*;
  import kl_cnp_pkg::*;
  import kl_tems_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter int unsigned Lead = 32
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         rsv_valid,
    input  logic           [RW_BITS-1:0] rsv_dc,
    input  kl_cnp_kind_t                 rsv_kind,
    output logic                         rsv_ready,
    input  kl_lane_ctl_t                 in_ctl,
    input  kl_lane_pairs_t               in_pair,
    input  kl_cost_t                     in_offset,
    output kl_lane_ctl_t                 out_ctl,
    output kl_lane_pairs_t               out_pair,
    output kl_found_t      [  LANES-1:0] out_found
);

  kl_cnp_in_cmd_t in_cmd;
  kl_cnp_cmd_t cmd;
  kl_cnp_kind_t out_sel;
  logic [(1<<RW_BITS)-1:0] tems_fits;
  logic tems_accept;
  kl_tems_cmd_t tems_cmd;
  kl_lane_pairs_t ems_pair;
  kl_lane_pairs_t tems_pair;
  kl_found_t [LANES-1:0] ems_found;

  kl_cnp_sched #(
      .Cfg (Cfg),
      .Lead(Lead)
  ) u_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .rsv_valid  (rsv_valid),
      .rsv_dc     (rsv_dc),
      .rsv_kind   (rsv_kind),
      .rsv_ready  (rsv_ready),
      .tems_fits  (tems_fits),
      .tems_accept(tems_accept),
      .in_ctl     (in_ctl),
      .in_offset  (in_offset),
      .in_cmd     (in_cmd),
      .cmd        (cmd),
      .out_ctl    (out_ctl),
      .out_sel    (out_sel)
  );

  kl_tems_sched #(
      .Cfg (Cfg),
      .Lead(Lead)
  ) u_tems_sched (
      .clk      (clk),
      .rst_n    (rst_n),
      .accept   (tems_accept),
      .accept_dc(rsv_dc),
      .fits     (tems_fits),
      .cmd      (tems_cmd)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    kl_cnp_proc #(
        .Cfg(Cfg)
    ) u_proc (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_cmd   (in_cmd),
        .in_pair  (in_pair[lane]),
        .cmd      (cmd),
        .out_pair (ems_pair[lane]),
        .out_found(ems_found[lane])
    );

    kl_tems #(
        .Cfg(Cfg)
    ) u_tems (
        .clk     (clk),
        .rst_n   (rst_n),
        .cmd     (tems_cmd),
        .in_pair (in_pair[lane]),
        .out_pair(tems_pair[lane])
    );

    // a T-EMS output always has 16 real entries
    assign out_pair[lane]  = out_sel == KL_CNP_TEMS ? tems_pair[lane] : ems_pair[lane];
    assign out_found[lane] = out_sel == KL_CNP_TEMS ? kl_found_t'(MSG_LEN) : ems_found[lane];
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  // The checks skip time zero, where a random start state can show a clock edge before the
  // testbench has lowered rst_n.
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    rsv_valid && !rsv_ready |=> rsv_valid && $stable(
      rsv_dc
  ) && $stable(
      rsv_kind
  ))
  else $error("kl_cnp: reservation withdrawn or changed before it was accepted");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
