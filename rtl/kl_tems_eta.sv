// Column state of one eta in the extra column: c1, e1 and c2 from the minima table, and the
// running Q and R. A pricing lane serves two etas, and each takes the prices of its own steps,
// ordered by cost and then by the lower symbol a of the pair.
module kl_tems_eta
  import kl_pkg::*;
  import kl_tems_pkg::*;
(
    input  logic            clk,
    input  logic            load,
    input  kl_tems_minima_t own,
    input  logic            take,
    input  kl_sym_t         low,
    input  kl_tems_price_t  q_price,
    input  kl_tems_price_t  r_price,
    output kl_tems_column_t column
);

  /* verilator no_inline_module */

  typedef struct packed {
    kl_tems_key_t        key;
    kl_sym_t             low;
    kl_tems_edge_t [1:0] path;
  } best_t;

  kl_tems_key_t c1_q;
  kl_tems_edge_t e1_q;
  kl_tems_key_t c2_q;
  best_t q_best_q;
  best_t r_best_q;

  // Q starts as the single c1 and R as absent, both with a = 0. A pair has a >= 1, so it
  // beats neither at equal cost, and an absent price never replaces either.
  always_ff @(posedge clk) begin
    if (load) begin
      c1_q <= own.count >= 2'd1 ? kl_tems_key_t'(own.entry[0].cost) : '1;
      e1_q <= own.count >= 2'd1 ? own.entry[0].edge_idx : NO_EDGE;
      c2_q <= own.count >= 2'd2 ? kl_tems_key_t'(own.entry[1].cost) : '1;
      q_best_q.key <= own.count >= 2'd1 ? kl_tems_key_t'(own.entry[0].cost) : '1;
      q_best_q.low <= '0;
      q_best_q.path <= '{own.count >= 2'd1 ? own.entry[0].edge_idx : NO_EDGE, NO_EDGE};
      r_best_q <= '{key: '1, low: '0, path: '{NO_EDGE, NO_EDGE}};
    end else if (take) begin
      if ({q_price.key, low} < {q_best_q.key, q_best_q.low}) begin
        q_best_q <= '{key: q_price.key, low: low, path: q_price.path};
      end
      if ({r_price.key, low} < {r_best_q.key, r_best_q.low}) begin
        r_best_q <= '{key: r_price.key, low: low, path: r_price.path};
      end
    end
  end

  // absent values leave as 255
  always_comb begin
    column.q_cost = kl_cost_t'(q_best_q.key == '1 ? kl_tems_key_t'(COST_MAX) : q_best_q.key);
    column.q_path = q_best_q.path;
    column.c1 = kl_cost_t'(c1_q == '1 ? kl_tems_key_t'(COST_MAX) : c1_q);
    column.e1 = e1_q;
    column.c2 = kl_cost_t'(c2_q == '1 ? kl_tems_key_t'(COST_MAX) : c2_q);
    column.r_cost = kl_cost_t'(r_best_q.key == '1 ? kl_tems_key_t'(COST_MAX) : r_best_q.key);
    column.r_path = r_best_q.path;
  end

endmodule
