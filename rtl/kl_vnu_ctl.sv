// Slot set-up shared by the message and decision paths of the VNU. The lane control
// runs down a pipeline of Stages registers, beat 0 loads the message lookups and holds
// the slot's offset and shorten flags, and the intrinsic costs are delayed three cycles
// so that they meet the lookup outputs.
module kl_vnu_ctl
  import kl_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned Stages = 24
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  kl_lane_ctl_t               in_ctl,
    input  kl_lane_costs_t             in_cost,
    input  logic           [LANES-1:0] in_shorten,
    input  kl_cost_t                   in_offset,
    output kl_lane_ctl_t   [ Stages:1] stage_ctl,
    output logic                       load,
    output logic                       first,
    output kl_cost_t                   offset,
    output logic           [LANES-1:0] shorten,
    output kl_lane_costs_t             cost
);

  localparam int unsigned LookupDelay = 3;

  kl_lane_costs_t [LookupDelay:1] cost_q;

  // control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_ctl <= '0;
    end else begin
      stage_ctl <= {stage_ctl[Stages-1:1], in_ctl};
    end
  end

  assign load  = in_ctl.valid && in_ctl.beat == '0;
  assign first = stage_ctl[1].valid && stage_ctl[1].beat == '0;

  // held from beat 0 for the whole slot
  always_ff @(posedge clk) begin
    if (load) begin
      offset  <= in_offset;
      shorten <= in_shorten;
    end
  end

  // intrinsic costs in step with the lookups
  always_ff @(posedge clk) begin
    cost_q <= {cost_q[LookupDelay-1:1], in_cost};
  end

  assign cost = cost_q[LookupDelay];

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n)
      in_ctl.valid && in_ctl.beat != BEAT_BITS'(MSG_LEN - 1)
      |=> in_ctl.valid && in_ctl.beat == $past(
      in_ctl.beat
  ) + 1'b1)
  else $error("%m: a slot's beats must come on consecutive cycles");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
