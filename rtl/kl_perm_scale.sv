// Symbols of 16 lanes of pairs times or over one coefficient, costs unchanged
module kl_perm_scale
  import kl_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter bit Divide = 1'b0
) (
    input  logic           clk,
    input  logic           rst_n,
    input  kl_lane_ctl_t   in_ctl,
    input  kl_lane_pairs_t in_pair,
    input  kl_sym_t        in_coef,
    output kl_lane_ctl_t   out_ctl,
    output kl_lane_pairs_t out_pair
);

  localparam int unsigned Order = GF_SIZE - 1;

  kl_lane_ctl_t ctl_q;
  kl_sym_t coef_log;
  logic coef_zero;
  kl_sym_t scale_log;
  kl_sym_t scale_log_q;
  kl_sym_t [LANES-1:0] sym_log;
  logic [LANES-1:0] sym_zero;
  kl_sym_t [LANES-1:0] sym_log_q;
  logic [LANES-1:0] sym_zero_q;
  kl_cost_t [LANES-1:0] cost_q;
  kl_sym_t [LANES-1:0] product;

  // logarithms
  kl_gf_log u_coef_log (
      .sym (in_coef),
      .log (coef_log),
      .zero(coef_zero)
  );

  // Division adds 63 - log h rather than subtracting, so the sum stays within the table
  if (Divide) begin : g_divide
    assign scale_log = kl_sym_t'(Order) - coef_log;
  end else begin : g_multiply
    assign scale_log = coef_log;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_log
    kl_gf_log u_sym_log (
        .sym (in_pair[lane].sym),
        .log (sym_log[lane]),
        .zero(sym_zero[lane])
    );
  end

  always_ff @(posedge clk) begin
    scale_log_q <= scale_log;
    sym_log_q   <= sym_log;
    sym_zero_q  <= sym_zero | {LANES{coef_zero}};
    for (int lane = 0; lane < LANES; lane++) begin
      cost_q[lane] <= in_pair[lane].cost;
    end
  end

  // antilogarithms
  for (genvar lane = 0; lane < LANES; lane++) begin : g_exp
    kl_gf_exp u_exp (
        .power({1'b0, sym_log_q[lane]} + {1'b0, scale_log_q}),
        .sym  (product[lane])
    );
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      out_pair[lane].sym  <= sym_zero_q[lane] ? '0 : product[lane];
      out_pair[lane].cost <= cost_q[lane];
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

endmodule
