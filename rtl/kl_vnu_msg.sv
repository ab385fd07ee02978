// Variable-to-check messages of 16 lanes. Each beat adds the costs that the
// column's other one or two messages give to four symbols to their intrinsic
// costs, saturates once, sorts the four and merges them into the lane's running
// list of the 16 best. The list of a VN is complete seven cycles after its last
// beat and then leaves one pair per cycle through an output shift register, so
// the next VN's merges start at once.
module kl_vnu_msg
  import kl_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  kl_lane_ctl_t               in_ctl,
    input  kl_lane_costs_t             in_cost,
    input  kl_msg_t        [LANES-1:0] in_other,
    input  logic           [LANES-1:0] in_uniform,
    input  kl_msg_t        [LANES-1:0] in_other2,
    input  logic           [LANES-1:0] in_uniform2,
    input  logic           [LANES-1:0] in_shorten,
    input  kl_cost_t                   in_offset,
    output kl_lane_ctl_t               out_ctl,
    output kl_lane_pairs_t             out_pair
);

  localparam int unsigned Latency = VNU_MSG_LATENCY;
  localparam int unsigned MergeStage = 6;
  localparam int unsigned SumBits = COST_BITS + 2;

  kl_lane_ctl_t [Latency:1] stage_ctl;
  logic load;
  logic first;
  logic merge;
  logic merge_first;
  logic load_out;
  kl_cost_t offset;
  logic [LANES-1:0] shorten;
  kl_lane_costs_t cost;

  if (Latency != 24) begin : g_latency_check
    $error(
        "kl_vnu_msg: the list streams out for 16 cycles after stage 22, VNU_MSG_LATENCY must be 24"
    );
  end

  // control
  kl_vnu_ctl #(
      .Cfg   (Cfg),
      .Stages(Latency)
  ) u_ctl (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_ctl    (in_ctl),
      .in_cost   (in_cost),
      .in_shorten(in_shorten),
      .in_offset (in_offset),
      .stage_ctl (stage_ctl),
      .load      (load),
      .first     (first),
      .offset    (offset),
      .shorten   (shorten),
      .cost      (cost)
  );

  assign merge = stage_ctl[MergeStage].valid;
  assign merge_first = merge && stage_ctl[MergeStage].beat == '0;
  assign load_out    = stage_ctl[MergeStage+1].valid && stage_ctl[MergeStage+1].beat == BEAT_BITS'(MSG_LEN - 1);
  assign out_ctl = stage_ctl[Latency];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    kl_cost_t [3:0] other_cost;
    kl_cost_t [3:0] other2_cost;
    kl_cost_t [3:0] sum_q;
    kl_cost_t [3:0] sorted_cost;
    logic [3:0][1:0] sorted_index;

    kl_vnu_lookup #(
        .Cfg(Cfg)
    ) u_other (
        .clk       (clk),
        .load      (load),
        .in_msg    (in_other[lane]),
        .in_uniform(in_uniform[lane]),
        .first     (first),
        .beat      (stage_ctl[1].beat),
        .offset    (offset),
        .out_cost  (other_cost)
    );

    kl_vnu_lookup #(
        .Cfg(Cfg)
    ) u_other2 (
        .clk       (clk),
        .load      (load),
        .in_msg    (in_other2[lane]),
        .in_uniform(in_uniform2[lane]),
        .first     (first),
        .beat      (stage_ctl[1].beat),
        .offset    (offset),
        .out_cost  (other2_cost)
    );

    // saturated candidate costs
    always_ff @(posedge clk) begin
      for (int j = 0; j < 4; j++) begin
        logic [SumBits-1:0] sum;
        sum = SumBits'(cost[lane][j]) + SumBits'(other_cost[j]) + SumBits'(other2_cost[j]);
        sum_q[j] <= sum > SumBits'(COST_MAX) ? kl_cost_t'(COST_MAX) : kl_cost_t'(sum);
      end
    end

    kl_vnu_sort4 #(
        .Cfg(Cfg)
    ) u_sort (
        .clk      (clk),
        .in_cost  (sum_q),
        .out_cost (sorted_cost),
        .out_index(sorted_index)
    );

    kl_vnu_top16 #(
        .Cfg(Cfg)
    ) u_top16 (
        .clk       (clk),
        .merge     (merge),
        .first     (merge_first),
        .group_beat(stage_ctl[MergeStage].beat),
        .in_cost   (sorted_cost),
        .in_index  (sorted_index),
        .in_shorten(shorten[lane]),
        .load_out  (load_out),
        .out_index (stage_ctl[Latency-1].beat),
        .out_pair  (out_pair[lane])
    );
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n)
        load && !in_uniform[lane] |-> in_other[lane].found != '0 && in_other[lane].found <= FOUND_BITS'(MSG_LEN))
    else $error("kl_vnu_msg: lane %0d: found count out of range", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        load && !in_uniform2[lane] |-> in_other2[lane].found != '0 && in_other2[lane].found <= FOUND_BITS'(MSG_LEN))
    else $error("kl_vnu_msg: lane %0d: found count of the second message out of range", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        out_ctl.valid && out_ctl.beat == '0 |-> out_pair[lane].cost == '0)
    else $error("kl_vnu_msg: lane %0d: first pair has a cost", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        out_ctl.valid && out_ctl.beat != '0 |-> out_pair[lane].cost >= $past(
        out_pair[lane].cost
    ))
    else $error("kl_vnu_msg: lane %0d: costs out of order", lane);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
