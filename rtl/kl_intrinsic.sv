// Intrinsic symbol costs from the six soft LLRs of each lane's VN. On beat 0 we
// form the half sums of the flipped-bit magnitudes for the low and the high
// three bits of the symbol, eight of each, and hold them for the slot. Beat b
// then adds the pairs for symbols 4b to 4b+3 and saturates at 255. A slot that
// comes with symbol costs passes them through, four a beat, at the same latency.
module kl_intrinsic
  import kl_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  kl_lane_ctl_t               in_ctl,
    input  kl_vn_llr_t     [LANES-1:0] in_llr,
    input  logic                       in_costs,
    input  kl_lane_costs_t             in_cost,
    output kl_lane_ctl_t               out_ctl,
    output kl_lane_costs_t             out_cost
);

  localparam int unsigned HalfBits = GF_BITS / 2;
  localparam int unsigned Halves = 1 << HalfBits;
  localparam int unsigned MagBits = LLR_BITS;
  localparam int unsigned HalfSumBits = MagBits + 2;
  localparam int unsigned SumBits = HalfSumBits + 1;

  typedef logic [MagBits-1:0] magnitude_t;
  typedef logic [HalfSumBits-1:0] half_sum_t;
  typedef logic [SumBits-1:0] sum_t;

  kl_lane_ctl_t ctl_q;
  logic load;
  logic costs_q;
  kl_lane_costs_t cost_q;
  half_sum_t [LANES-1:0][Halves-1:0] low_sum;
  half_sum_t [LANES-1:0][Halves-1:0] high_sum;
  half_sum_t [LANES-1:0][Halves-1:0] low_q;
  half_sum_t [LANES-1:0][Halves-1:0] high_q;

  if (INTR_LATENCY != 2) begin : g_latency_check
    $error("kl_intrinsic: the pipeline is two stages deep, INTR_LATENCY must be 2");
  end

  assign load = in_ctl.valid && in_ctl.beat == '0;

  // half sums
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    magnitude_t [GF_BITS-1:0] magnitude;
    logic [GF_BITS-1:0] hard;

    for (genvar bit_index = 0; bit_index < GF_BITS; bit_index++) begin : g_bit
      kl_llr_t llr;
      assign llr = in_llr[lane][bit_index];
      assign hard[bit_index] = llr[LLR_BITS-1];
      assign magnitude[bit_index] = hard[bit_index] ? magnitude_t'(-llr) : magnitude_t'(llr);
    end

    always_comb begin
      for (int half = 0; half < Halves; half++) begin
        low_sum[lane][half]  = '0;
        high_sum[lane][half] = '0;
        for (int bit_index = 0; bit_index < HalfBits; bit_index++) begin
          if (half[bit_index] != hard[bit_index]) begin
            low_sum[lane][half] += half_sum_t'(magnitude[bit_index]);
          end
          if (half[bit_index] != hard[HalfBits+bit_index]) begin
            high_sum[lane][half] += half_sum_t'(magnitude[HalfBits+bit_index]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      low_q  <= low_sum;
      high_q <= high_sum;
    end
  end

  // symbol costs of the slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      costs_q <= 1'b0;
    end else if (load) begin
      costs_q <= in_costs;
    end
  end

  always_ff @(posedge clk) begin
    cost_q <= in_cost;
  end

  // costs of the beat
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int j = 0; j < 4; j++) begin
        sum_t sum;
        sum = sum_t'(low_q[lane][{ctl_q.beat[0], 2'(j)}]) + sum_t'(high_q[lane][ctl_q.beat[BEAT_BITS-1:1]]);
        if (costs_q) begin
          out_cost[lane][j] <= cost_q[lane][j];
        end else begin
          out_cost[lane][j] <= sum > sum_t'(COST_MAX) ? kl_cost_t'(COST_MAX) : kl_cost_t'(sum);
        end
      end
    end
  end

  // control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_q   <= '0;
      out_ctl <= '0;
    end else begin
      ctl_q   <= in_ctl;
      out_ctl <= ctl_q;
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n)
      in_ctl.valid && in_ctl.beat != BEAT_BITS'(MSG_LEN - 1) |=> in_ctl.valid && in_ctl.beat == $past(
      in_ctl.beat
  ) + 1'b1)
  else $error("kl_intrinsic: a slot's beats must come on consecutive cycles");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
