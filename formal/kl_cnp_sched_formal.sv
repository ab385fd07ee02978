// Proof harness of the check-node scheduler with a short lead and few row weights
module kl_cnp_sched_formal
  import kl_pkg::*;
  import kl_cnp_pkg::*;
#(
    parameter int unsigned MaxDc = 4,
    parameter int unsigned Lead = 4
) (
    input logic                 clk,
    input logic                 rsv_valid,
    input logic [RW_BITS-1:0]   rsv_dc,
    input kl_cnp_kind_t         rsv_kind,
    input logic [(1<<RW_BITS)-1:0] tems_fits,
    input kl_lane_ctl_t         in_ctl,
    input kl_cost_t             in_offset
);

  function automatic kl_cfg_t formal_cfg();
    kl_cfg_t cfg;
    cfg = KL_CFG;
    cfg.max_row_weight = MaxDc;
    cfg.ems_max_row_weight = MaxDc;
    return cfg;
  endfunction

  localparam kl_cfg_t Cfg = formal_cfg();

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  logic rsv_ready;
  logic tems_accept;
  kl_cnp_in_cmd_t in_cmd;
  kl_cnp_cmd_t cmd;
  kl_lane_ctl_t out_ctl;
  kl_cnp_kind_t out_sel;

`ifdef KL_CNP_EMS_ONLY
  env_ems: assume property (@(posedge clk) rsv_kind == KL_CNP_EMS);
`endif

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

  // a second start of each ECN unit, where its spacing check first means something
  logic fwd_seen_q;
  logic bwd_seen_q;
  logic merge_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_seen_q <= 1'b0;
      bwd_seen_q <= 1'b0;
      merge_seen_q <= 1'b0;
    end else begin
      fwd_seen_q <= fwd_seen_q || cmd.fwd_start;
      bwd_seen_q <= bwd_seen_q || cmd.bwd_start;
      merge_seen_q <= merge_seen_q || cmd.merge_start;
    end
  end

  second_fwd: cover property (@(posedge clk) rst_n && fwd_seen_q && cmd.fwd_start);
  second_bwd: cover property (@(posedge clk) rst_n && bwd_seen_q && cmd.bwd_start);
  second_merge: cover property (@(posedge clk) rst_n && merge_seen_q && cmd.merge_start);

endmodule
