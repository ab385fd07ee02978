// Sorts the four candidates of a beat by cost, the lower symbol first on equal costs, in two stages
module kl_vnu_sort4
  import kl_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                clk,
    input  kl_cost_t [3:0]      in_cost,
    output kl_cost_t [3:0]      out_cost,
    output logic     [3:0][1:0] out_index
);

  kl_cost_t [3:0] cost_q;
  logic [3:0][3:0] ahead;
  logic [3:0][3:0] ahead_q;
  logic [3:0][1:0] rank;

  // ahead[a][b]: candidate a goes ahead of candidate b
  always_comb begin
    ahead = '0;
    for (int a = 0; a < 4; a++) begin
      for (int b = 0; b < 4; b++) begin
        if (a < b) begin
          ahead[a][b] = in_cost[a] <= in_cost[b];
        end else if (a > b) begin
          ahead[a][b] = in_cost[a] < in_cost[b];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    cost_q  <= in_cost;
    ahead_q <= ahead;
  end

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      rank[b] = '0;
      for (int a = 0; a < 4; a++) begin
        rank[b] += 2'(ahead_q[a][b]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int position = 0; position < 4; position++) begin
      out_cost[position]  <= '0;
      out_index[position] <= '0;
      for (int b = 0; b < 4; b++) begin
        if (rank[b] == 2'(position)) begin
          out_cost[position]  <= cost_q[b];
          out_index[position] <= 2'(b);
        end
      end
    end
  end

endmodule
