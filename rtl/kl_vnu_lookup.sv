// Cost that a stored message gives to symbols 4b to 4b+3, one lane, three stages from beat b
module kl_vnu_lookup
  import kl_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                     clk,
    input  logic                     load,
    input  kl_msg_t                  in_msg,
    input  logic                     in_uniform,
    input  logic                     first,
    input  logic     [BEAT_BITS-1:0] beat,
    input  kl_cost_t                 offset,
    output kl_cost_t [          3:0] out_cost
);

  localparam int unsigned MissingBits = COST_BITS + 1;

  kl_msg_t msg_q;
  logic uniform_q;
  logic uniform_hold_q;
  kl_cost_t missing_q;
  logic [MissingBits-1:0] missing_sum;
  logic [3:0] hit;
  kl_cost_t [3:0] list_cost;
  logic [3:0] hit_q;
  kl_cost_t [3:0] list_cost_q;

  // Held from beat 0 for the whole slot
  always_ff @(posedge clk) begin
    if (load) begin
      msg_q     <= in_msg;
      uniform_q <= in_uniform;
    end
  end

  // missing cost
  assign missing_sum = MissingBits'(msg_q.pair[BEAT_BITS'(msg_q.found - 1'b1)].cost) + MissingBits'(offset);

  always_ff @(posedge clk) begin
    if (first) begin
      missing_q      <= missing_sum > MissingBits'(COST_MAX) ? kl_cost_t'(COST_MAX) : kl_cost_t'(missing_sum);
      uniform_hold_q <= uniform_q;
    end
  end

  // list search over the 16 entries, one-hot since the symbols are distinct
  always_comb begin
    for (int j = 0; j < 4; j++) begin
      hit[j]       = 1'b0;
      list_cost[j] = '0;
      for (int entry = 0; entry < MSG_LEN; entry++) begin
        if (msg_q.pair[entry].sym == {beat, 2'(j)}) begin
          hit[j]       = 1'b1;
          list_cost[j] = list_cost[j] | msg_q.pair[entry].cost;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    hit_q       <= hit;
    list_cost_q <= list_cost;
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < 4; j++) begin
      if (uniform_hold_q) begin
        out_cost[j] <= '0;
      end else if (hit_q[j]) begin
        out_cost[j] <= list_cost_q[j];
      end else begin
        out_cost[j] <= missing_q;
      end
    end
  end

endmodule
