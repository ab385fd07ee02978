// Symbol permutation of the messages on their way to (times h) and back from (over h) the check nodes
module kl_perm
  import kl_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  kl_lane_ctl_t               mul_in_ctl,
    input  kl_lane_pairs_t             mul_in_pair,
    input  kl_sym_t                    mul_in_coef,
    output kl_lane_ctl_t               mul_out_ctl,
    output kl_lane_pairs_t             mul_out_pair,
    input  kl_lane_ctl_t               div_in_ctl,
    input  kl_lane_pairs_t             div_in_pair,
    input  kl_found_t      [LANES-1:0] div_in_found,
    input  kl_sym_t                    div_in_coef,
    output kl_lane_ctl_t               div_out_ctl,
    output kl_lane_pairs_t             div_out_pair,
    output kl_found_t      [LANES-1:0] div_out_found
);

  kl_found_t [PERM_LATENCY-1:0][LANES-1:0] found_q;

  if (PERM_LATENCY != 2) begin : g_latency_check
    $error("kl_perm: the scale pipelines are two stages deep, PERM_LATENCY must be 2");
  end

  kl_perm_scale #(
      .Cfg   (Cfg),
      .Divide(1'b0)
  ) u_mul (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_ctl  (mul_in_ctl),
      .in_pair (mul_in_pair),
      .in_coef (mul_in_coef),
      .out_ctl (mul_out_ctl),
      .out_pair(mul_out_pair)
  );

  kl_perm_scale #(
      .Cfg   (Cfg),
      .Divide(1'b1)
  ) u_div (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_ctl  (div_in_ctl),
      .in_pair (div_in_pair),
      .in_coef (div_in_coef),
      .out_ctl (div_out_ctl),
      .out_pair(div_out_pair)
  );

  always_ff @(posedge clk) begin
    found_q[0] <= div_in_found;
    for (int stage = 1; stage < PERM_LATENCY; stage++) begin
      found_q[stage] <= found_q[stage-1];
    end
  end

  assign div_out_found = found_q[PERM_LATENCY-1];

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n) div_in_ctl.valid |-> div_in_coef != '0)
  else $error("kl_perm: division by 0");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
