// Hard decisions of 16 lanes. Each beat adds the costs that the new message
// and the column's other one or two messages give to four symbols to their
// intrinsic costs, unsaturated, and keeps the lowest of the four. A running
// minimum over the 16 beats gives the decision, the lower symbol winning ties
// because the beats come in symbol order.
module kl_vnu_dec
  import kl_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  kl_lane_ctl_t               in_ctl,
    input  kl_lane_costs_t             in_cost,
    input  kl_msg_t        [LANES-1:0] in_new,
    input  kl_msg_t        [LANES-1:0] in_other,
    input  logic           [LANES-1:0] in_uniform,
    input  kl_msg_t        [LANES-1:0] in_other2,
    input  logic           [LANES-1:0] in_uniform2,
    input  logic           [LANES-1:0] in_shorten,
    input  kl_cost_t                   in_offset,
    output kl_lane_ctl_t               out_ctl,
    output kl_sym_t        [LANES-1:0] out_sym
);

  localparam int unsigned Latency = VNU_DEC_LATENCY;
  localparam int unsigned MinStage = 6;
  localparam int unsigned PostBits = COST_BITS + 2;

  typedef logic [PostBits-1:0] post_t;

  kl_lane_ctl_t [Latency:1] stage_ctl;
  logic load;
  logic first;
  logic track;
  logic track_first;
  logic capture;
  kl_cost_t offset;
  logic [LANES-1:0] shorten;
  kl_lane_costs_t cost;

  if (Latency != 24) begin : g_latency_check
    $error("kl_vnu_dec: the decision is ready at stage 22, VNU_DEC_LATENCY must be 24");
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

  assign track = stage_ctl[MinStage].valid;
  assign track_first = track && stage_ctl[MinStage].beat == '0;
  assign capture     = stage_ctl[MinStage+1].valid && stage_ctl[MinStage+1].beat == BEAT_BITS'(MSG_LEN - 1);

  always_comb begin
    out_ctl       = stage_ctl[Latency];
    out_ctl.valid = stage_ctl[Latency].valid && stage_ctl[Latency].beat == '0;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    kl_cost_t [3:0] new_cost;
    kl_cost_t [3:0] other_cost;
    kl_cost_t [3:0] other2_cost;
    post_t [3:0] post_q;
    post_t [1:0] pair_min_q;
    logic [1:0] pair_index_q;
    post_t group_min_q;
    logic [1:0] group_index_q;
    post_t best_q;
    kl_sym_t best_sym_q;
    logic best_shorten_q;
    kl_sym_t result_q;

    kl_vnu_lookup #(
        .Cfg(Cfg)
    ) u_new (
        .clk       (clk),
        .load      (load),
        .in_msg    (in_new[lane]),
        .in_uniform(1'b0),
        .first     (first),
        .beat      (stage_ctl[1].beat),
        .offset    (offset),
        .out_cost  (new_cost)
    );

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

    // a-posteriori costs
    always_ff @(posedge clk) begin
      for (int j = 0; j < 4; j++) begin
        post_q[j] <= post_t'(cost[lane][j]) + post_t'(new_cost[j]) + post_t'(other_cost[j]) + post_t'(other2_cost[j]);
      end
    end

    // lowest of the four, in two stages
    always_ff @(posedge clk) begin
      for (int pair = 0; pair < 2; pair++) begin
        if (post_q[2*pair+1] < post_q[2*pair]) begin
          pair_min_q[pair]   <= post_q[2*pair+1];
          pair_index_q[pair] <= 1'b1;
        end else begin
          pair_min_q[pair]   <= post_q[2*pair];
          pair_index_q[pair] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (pair_min_q[1] < pair_min_q[0]) begin
        group_min_q   <= pair_min_q[1];
        group_index_q <= {1'b1, pair_index_q[1]};
      end else begin
        group_min_q   <= pair_min_q[0];
        group_index_q <= {1'b0, pair_index_q[0]};
      end
    end

    // running minimum over the beats
    always_ff @(posedge clk) begin
      if (track_first || (track && group_min_q < best_q)) begin
        best_q     <= group_min_q;
        best_sym_q <= {stage_ctl[MinStage].beat, group_index_q};
      end
      if (track_first) begin
        best_shorten_q <= shorten[lane];
      end
    end

    always_ff @(posedge clk) begin
      if (capture) begin
        result_q <= best_shorten_q ? '0 : best_sym_q;
      end
      out_sym[lane] <= result_q;
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n)
        load |-> in_new[lane].found != '0 && in_new[lane].found <= FOUND_BITS'(MSG_LEN))
    else $error("kl_vnu_dec: lane %0d: found count of the new message out of range", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        load && !in_uniform[lane] |-> in_other[lane].found != '0 && in_other[lane].found <= FOUND_BITS'(MSG_LEN))
    else $error("kl_vnu_dec: lane %0d: found count of the other message out of range", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        load && !in_uniform2[lane] |-> in_other2[lane].found != '0 && in_other2[lane].found <= FOUND_BITS'(MSG_LEN))
    else $error("kl_vnu_dec: lane %0d: found count of the second other message out of range", lane);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
