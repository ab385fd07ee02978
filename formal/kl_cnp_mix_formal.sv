// Proof harness of the check-node scheduler with EMS and T-EMS rows mixed, with the T-EMS
// sequencer wired as in kl_cnp or with a free engine fit
module kl_cnp_mix_formal
  import kl_pkg::*;
  import kl_cnp_pkg::*;
#(
    parameter int unsigned EmsMaxDc = 4,
    parameter int unsigned MaxDc = 4,
    parameter int unsigned Lead = 2,
    parameter bit Engine = 1'b0
) (
    input logic                         clk,
    input logic                         rsv_valid,
    input logic         [  RW_BITS-1:0] rsv_dc,
    input kl_cnp_kind_t                 rsv_kind,
    input logic      [(1<<RW_BITS)-1:0] free_fits,
    input kl_lane_ctl_t                 in_ctl,
    input kl_cost_t                     in_offset
);

  function automatic kl_cfg_t formal_cfg();
    kl_cfg_t cfg;
    cfg = KL_CFG;
    cfg.ems_max_row_weight = EmsMaxDc;
    cfg.max_row_weight = MaxDc;
    return cfg;
  endfunction

  localparam kl_cfg_t Cfg = formal_cfg();

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  logic rsv_ready;
  logic [(1<<RW_BITS)-1:0] tems_fits;
  logic tems_accept;
  kl_cnp_in_cmd_t in_cmd;
  kl_cnp_cmd_t cmd;
  kl_lane_ctl_t out_ctl;
  kl_cnp_kind_t out_sel;

  kl_cnp_sched #(
      .Cfg (Cfg),
      .Lead(Lead)
  ) u_dut (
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

  if (Engine) begin : g_engine
    kl_tems_pkg::kl_tems_cmd_t tems_cmd;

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
  end else begin : g_free
    assign tems_fits = free_fits;
  end

endmodule
