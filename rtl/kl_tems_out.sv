// Output selection of the T-EMS engine. The extra column is held for the row's whole
// output, and each edge prices its 64 candidates four a cycle in ascending symbol order.
// The groups are sorted and merged into the 16 best as in the VNU, and the list of an
// edge streams out while the next edge's groups are merged, one pair a cycle.
module kl_tems_out
  import kl_pkg::*;
  import kl_tems_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG
) (
    input  logic                          clk,
    input  logic                          rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // the output uses only its own fields of the command
    input  kl_tems_cmd_t                  cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kl_tems_columns_t              in_columns,
    input  kl_sym_t          [MAX_RW-1:0] in_z,
    input  kl_sym_t                       in_beta,
    output kl_pair_t                      out_pair
);

  localparam int unsigned Group = 4;
  localparam int unsigned LowBits = $clog2(Group);
  localparam int unsigned HighBits = GF_BITS - LowBits;

  typedef kl_tems_column_t [Group-1:0] column_group_t;

  kl_tems_column_t column_q[1:DEVIATIONS];
  kl_tems_column_t column_by_eta[GF_SIZE];
  kl_sym_t [MAX_RW-1:0] z_q;
  kl_sym_t beta_q;
  logic busy_q;
  logic column_load_q;

  logic shift_valid_q;
  logic [BEAT_BITS-1:0] shift_group_q;
  kl_tems_edge_t shift_edge_q;
  kl_sym_t shift_q;

  logic fetch_valid_q;
  logic [BEAT_BITS-1:0] fetch_group_q;
  kl_tems_edge_t fetch_edge_q;
  logic [LowBits-1:0] fetch_low_q;
  logic fetch_zero_q;
  column_group_t fetch_column_q;
  column_group_t fetch_column;

  logic price_valid_q;
  logic [BEAT_BITS-1:0] price_group_q;
  kl_cost_t [Group-1:0] price_cost_q;

  logic [1:0] sort_valid_q;
  logic [1:0][BEAT_BITS-1:0] sort_group_q;
  logic load_out_q;

  kl_cost_t [Group-1:0] sorted_cost;
  logic [Group-1:0][1:0] sorted_index;

  // Each part of the row is loaded one cycle before its first read. The columns are read
  // a cycle after z, so they are also loaded a cycle later, when the lanes still hold them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_load_q <= 1'b0;
    end else begin
      column_load_q <= cmd.out_load;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd.out_load) begin
      z_q <= in_z;
      beta_q <= in_beta;
    end
    if (column_load_q) begin
      for (int eta = 1; eta <= DEVIATIONS; eta++) begin
        column_q[eta] <= in_columns[eta];
      end
    end
  end

  // The candidates of edge i and symbol a have eta = a XOR beta XOR z_i
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_valid_q <= 1'b0;
      fetch_valid_q <= 1'b0;
      price_valid_q <= 1'b0;
    end else begin
      shift_valid_q <= cmd.out_valid;
      fetch_valid_q <= shift_valid_q;
      price_valid_q <= fetch_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    shift_group_q <= cmd.out_group;
    shift_edge_q  <= cmd.out_edge;
    shift_q       <= beta_q ^ (cmd.out_edge < kl_tems_edge_t'(MAX_RW) ? z_q[cmd.out_edge] : '0);
  end

  // fetch the four columns of the group
  always_comb begin
    column_by_eta[0] = '0;
    for (int eta = 1; eta <= DEVIATIONS; eta++) begin
      column_by_eta[eta] = column_q[eta];
    end
  end

  always_ff @(posedge clk) begin
    logic [HighBits-1:0] high;
    high = shift_group_q ^ shift_q[GF_BITS-1:LowBits];
    fetch_group_q <= shift_group_q;
    fetch_edge_q  <= shift_edge_q;
    fetch_low_q   <= shift_q[LowBits-1:0];
    fetch_zero_q  <= high == '0;
    for (int low = 0; low < Group; low++) begin
      fetch_column_q[low] <= column_by_eta[{high, LowBits'(low)}];
    end
  end

  // price each candidate
  always_comb begin
    for (int candidate = 0; candidate < Group; candidate++) begin
      fetch_column[candidate] = fetch_column_q[LowBits'(candidate)^fetch_low_q];
    end
  end

  always_ff @(posedge clk) begin
    price_group_q <= fetch_group_q;
    for (int candidate = 0; candidate < Group; candidate++) begin
      kl_tems_column_t column;
      kl_cost_t single;
      kl_cost_t pair;
      column = fetch_column[candidate];
      single = column.e1 == fetch_edge_q ? column.c2 : column.c1;
      pair = column.r_path[0] == fetch_edge_q || column.r_path[1] == fetch_edge_q ? kl_cost_t'(COST_MAX)
          : column.r_cost;
      if (fetch_zero_q && (LowBits'(candidate) ^ fetch_low_q) == '0) begin
        price_cost_q[candidate] <= '0;
      end else if (column.q_path[0] != fetch_edge_q && column.q_path[1] != fetch_edge_q) begin
        price_cost_q[candidate] <= column.q_cost;
      end else begin
        price_cost_q[candidate] <= pair < single ? pair : single;
      end
    end
  end

  // sort the group and merge it into the edge's list
  kl_vnu_sort4 #(
      .Cfg(Cfg)
  ) u_sort (
      .clk      (clk),
      .in_cost  (price_cost_q),
      .out_cost (sorted_cost),
      .out_index(sorted_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sort_valid_q <= '0;
      load_out_q   <= 1'b0;
    end else begin
      sort_valid_q <= {sort_valid_q[0], price_valid_q};
      load_out_q   <= sort_valid_q[1] && sort_group_q[1] == '1;
    end
  end

  always_ff @(posedge clk) begin
    sort_group_q <= {sort_group_q[0], price_group_q};
  end

  kl_vnu_top16 #(
      .Cfg(Cfg)
  ) u_top16 (
      .clk       (clk),
      .merge     (sort_valid_q[1]),
      .first     (sort_valid_q[1] && sort_group_q[1] == '0),
      .group_beat(sort_group_q[1]),
      .in_cost   (sorted_cost),
      .in_index  (sorted_index),
      .in_shorten(1'b0),
      .load_out  (load_out_q),
      .out_index ('0),
      .out_pair  (out_pair)
  );

  // The set is taken from its load to the row's last read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (cmd.out_load) begin
      busy_q <= 1'b1;
    end else if (cmd.out_valid && cmd.out_last) begin
      busy_q <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  // The pipeline stages of the package are counted by hand, and three of them live in the
  // VNU's sort and merge modules. We check each count here against the data, so that a stage
  // added anywhere on the path fails here rather than as a wrong cost further on.
  localparam int unsigned ListStages = SORT_STAGES + MERGE_STAGES + STREAM_STAGES;
  localparam int unsigned CheckSettle = SELECT_STAGES + ListStages;

  int unsigned check_age_q;
  kl_cost_t [SORT_STAGES-1:0][Group-1:0] check_cost_q;
  logic [COST_BITS+GF_BITS-1:0] check_group_best;
  logic [COST_BITS+GF_BITS-1:0] check_running;
  logic [COST_BITS+GF_BITS-1:0] check_best_q;
  kl_sym_t check_edge_best_q;
  logic [ListStages-1:0] check_first_q;
  logic check_sorted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_age_q <= 0;
    end else if (check_age_q < CheckSettle) begin
      check_age_q <= check_age_q + 1;
    end
  end

  // best (cost, symbol) of the priced group and of the edge so far
  always_comb begin
    check_group_best = '1;
    for (int candidate = 0; candidate < Group; candidate++) begin
      if ({price_cost_q[candidate], price_group_q, LowBits'(candidate)} < check_group_best) begin
        check_group_best = {price_cost_q[candidate], price_group_q, LowBits'(candidate)};
      end
    end
    check_running = price_group_q == '0 || check_group_best < check_best_q ? check_group_best
        : check_best_q;
  end

  always_ff @(posedge clk) begin
    if (price_valid_q) begin
      check_best_q <= check_running;
      if (price_group_q == '1) check_edge_best_q <= check_running[GF_BITS-1:0];
    end
  end

  // first group of each edge, ListStages cycles back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_first_q <= '0;
    end else begin
      check_first_q <= {check_first_q[ListStages-2:0], price_valid_q && price_group_q == '0};
    end
  end

  // the sorter's output is its input of SORT_STAGES cycles before, in (cost, index) order
  always_ff @(posedge clk) begin
    check_cost_q[0] <= price_cost_q;
    for (int stage = 1; stage < SORT_STAGES; stage++) begin
      check_cost_q[stage] <= check_cost_q[stage-1];
    end
  end

  always_comb begin
    check_sorted = 1'b1;
    for (int position = 0; position < Group; position++) begin
      if (sorted_cost[position] != check_cost_q[SORT_STAGES-1][sorted_index[position]]) begin
        check_sorted = 1'b0;
      end
      if (position > 0 && {sorted_cost[position-1], sorted_index[position-1]}
          >= {sorted_cost[position], sorted_index[position]}) begin
        check_sorted = 1'b0;
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  // The checks skip time zero, where a random start state can show a clock edge before the
  // testbench has lowered rst_n.
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cmd.out_load |-> !busy_q || (cmd.out_valid && cmd.out_last))
  else $error("kl_tems_out: extra column overwritten before the previous row's last read");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cmd.out_valid |-> busy_q)
  else $error("kl_tems_out: output read without a row");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    sort_valid_q[1] && sort_group_q[1] != '0 |-> $past(
      sort_valid_q[1]
  ) && sort_group_q[1] == $past(
      sort_group_q[1]
  ) + 1'b1)
  else $error("kl_tems_out: groups of an edge not merged back to back");

  // stage counts of OUT_STAGES
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0 || check_age_q < CheckSettle)
    price_valid_q == $past(
      cmd.out_valid, SELECT_STAGES
  ))
  else $error("kl_tems_out: the select stages differ from SELECT_STAGES");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0 || check_age_q < CheckSettle)
    $past(
      price_valid_q, SORT_STAGES
  ) |-> check_sorted)
  else $error("kl_tems_out: the sorted group is not the one priced SORT_STAGES cycles before");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0 || check_age_q < CheckSettle)
    check_first_q[ListStages-1] |-> out_pair.sym == check_edge_best_q && out_pair.cost == '0)
  else
    $error(
        "kl_tems_out: first pair of an edge is %0d at %0d, the edge's best symbol is %0d",
        $sampled(
            out_pair.sym
        ),
        $sampled(
            out_pair.cost
        ),
        $sampled(
            check_edge_best_q
        )
    );
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
