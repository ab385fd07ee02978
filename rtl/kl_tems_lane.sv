// One eta of the extra column. At each scan step the lane gets the minima of eta1 and of
// eta1 XOR eta and, when eta1 is the lower of the two, prices the pair once for Q and once
// without its own e1 for R. Which entries a price takes is worked out a step early from the
// scan register's next state, so the broadcast list only feeds the sums.
module kl_tems_lane
  import kl_pkg::*;
  import kl_tems_pkg::*;
(
    input  logic            clk,
    input  kl_sym_t         top_bit,
    input  logic            load,
    input  kl_tems_minima_t own,
    input  logic            price,
    input  kl_sym_t         eta1,
    input  kl_sym_t         price_low,
    input  kl_tems_minima_t list1,
    input  kl_tems_minima_t list2,
    input  kl_tems_minima_t next_list1,
    input  kl_tems_minima_t next_list2,
    output kl_tems_column_t column
);

  // Keep the lane a class of its own in Verilator. Flattened, the 1008 lanes of a CNP
  // made its C++ model too large to build for coverage.
  /* verilator no_inline_module */

  localparam int unsigned KeyBits = COST_BITS + 1;

  // A two-bit position can address a fourth entry, which no pick reaches. The tables below
  // get four entries, the last absent, so no read passes the end of an array.
  localparam int unsigned Slots = 4;

  // An absent price is all ones, above every cost
  typedef logic [KeyBits-1:0] key_t;

  typedef struct packed {
    key_t                key;
    kl_tems_edge_t [1:0] path;
  } price_t;

  typedef struct packed {
    key_t                key;
    kl_sym_t             low;
    kl_tems_edge_t [1:0] path;
  } best_t;

  // Positions of the first two entries of a list that are not on the dropped edge
  typedef struct packed {
    logic [1:0] first;
    logic [1:0] second;
  } pick_t;

  // Entries that a price takes, split when the first entries of a and b are on different edges
  typedef struct packed {
    logic  split;
    pick_t pick1;
    pick_t pick2;
  } choice_t;

  localparam price_t Absent = '{key: '1, path: '{NO_EDGE, NO_EDGE}};
  localparam best_t NoBest = '{key: '1, low: '1, path: '{NO_EDGE, NO_EDGE}};
  localparam pick_t Head = '{first: 2'd0, second: 2'd1};

  key_t own_c1_q;
  kl_tems_edge_t own_e1_q;
  key_t own_c2_q;
  price_t q_price_q;
  price_t r_price_q;
  best_t q_best_q;
  best_t r_best_q;
  logic enable;
  key_t sum[Slots][Slots];
  kl_tems_edge_t edge1[Slots];
  kl_tems_edge_t edge2[Slots];
  choice_t q_choice_q;
  choice_t r_choice_q;

  function automatic key_t add_costs(kl_cost_t first, kl_cost_t second);
    logic [COST_BITS:0] total;
    total = {1'b0, first} + {1'b0, second};
    return total[COST_BITS] ? key_t'(COST_MAX) : key_t'(total);
  endfunction

  function automatic pick_t without(kl_tems_minima_t minima, kl_tems_edge_t drop);
    pick_t pick;
    logic  drop0;
    logic  drop1;
    drop0 = minima.count >= 2'd1 && minima.entry[0].edge_idx == drop;
    drop1 = minima.count >= 2'd2 && minima.entry[1].edge_idx == drop;
    pick.first = drop0 ? 2'd1 : 2'd0;
    pick.second = drop0 || drop1 ? 2'd2 : 2'd1;
    return pick;
  endfunction

  function automatic choice_t choose(kl_tems_deviation_t [MINIMA-1:0] entry1,
                                     kl_tems_deviation_t [MINIMA-1:0] entry2, pick_t pick1,
                                     pick_t pick2);
    choice_t choice;
    choice.split = entry1[pick1.first].edge_idx != entry2[pick2.first].edge_idx;
    choice.pick1 = pick1;
    choice.pick2 = pick2;
    return choice;
  endfunction

  // Price of {a, b} from the entries that the choice takes from the lists of a and b.
  // The sums of every two entries are formed beforehand, so the choice only selects them.
  // An absent price keeps its path, which no output then uses.
  function automatic price_t price_pair(choice_t choice);
    price_t result;
    key_t cross1;
    key_t cross2;
    kl_tems_edge_t first1;
    kl_tems_edge_t first2;
    cross1 = sum[choice.pick1.first][choice.pick2.second];
    cross2 = sum[choice.pick1.second][choice.pick2.first];
    first1 = edge1[choice.pick1.first];
    first2 = edge2[choice.pick2.first];
    if (choice.split) begin
      result.key  = sum[choice.pick1.first][choice.pick2.first];
      result.path = '{first1, first2};
    end else if (cross1 <= cross2) begin
      result.key  = cross1;
      result.path = '{first1, edge2[choice.pick2.second]};
    end else begin
      result.key  = cross2;
      result.path = '{edge1[choice.pick1.second], first2};
    end
    return result;
  endfunction

  // Sums of every two entries, absent when either is. The third entries together are never priced.
  always_comb begin
    for (int first = 0; first < Slots; first++) begin
      for (int second = 0; second < Slots; second++) begin
        sum[first][second] = '1;
      end
    end
    for (int first = 0; first < MINIMA; first++) begin
      for (int second = 0; second < MINIMA; second++) begin
        if (32'(list1.count) > first && 32'(list2.count) > second &&
            (first < MINIMA - 1 || second < MINIMA - 1)) begin
          sum[first][second] = add_costs(list1.entry[first].cost, list2.entry[second].cost);
        end
      end
    end
  end

  always_comb begin
    for (int position = 0; position < Slots; position++) begin
      edge1[position] = NO_EDGE;
      edge2[position] = NO_EDGE;
    end
    for (int position = 0; position < MINIMA; position++) begin
      edge1[position] = list1.entry[position].edge_idx;
      edge2[position] = list2.entry[position].edge_idx;
    end
  end

  // choices of the next step
  always_ff @(posedge clk) begin
    q_choice_q <= choose(next_list1.entry, next_list2.entry, Head, Head);
    r_choice_q <= choose(
        next_list1.entry,
        next_list2.entry,
        without(
            next_list1, own_e1_q
        ),
        without(
            next_list2, own_e1_q)
    );
  end

  // pricing
  assign enable = price && (eta1 & top_bit) == '0;

  always_ff @(posedge clk) begin
    q_price_q <= enable ? price_pair(q_choice_q) : Absent;
    r_price_q <= enable ? price_pair(r_choice_q) : Absent;
  end

  // Running best, ordered by cost and then by a, which is the previous step's eta1 and kept
  // once for all lanes. Q starts as the single c1 with a = 0, which beats a pair of equal cost.
  always_ff @(posedge clk) begin
    if (load) begin
      own_c1_q <= own.count >= 2'd1 ? key_t'(own.entry[0].cost) : '1;
      own_e1_q <= own.count >= 2'd1 ? own.entry[0].edge_idx : NO_EDGE;
      own_c2_q <= own.count >= 2'd2 ? key_t'(own.entry[1].cost) : '1;
      q_best_q.key <= own.count >= 2'd1 ? key_t'(own.entry[0].cost) : '1;
      q_best_q.low <= '0;
      q_best_q.path <= '{own.count >= 2'd1 ? own.entry[0].edge_idx : NO_EDGE, NO_EDGE};
      r_best_q <= NoBest;
    end else begin
      if ({q_price_q.key, price_low} < {q_best_q.key, q_best_q.low}) begin
        q_best_q <= '{key: q_price_q.key, low: price_low, path: q_price_q.path};
      end
      if ({r_price_q.key, price_low} < {r_best_q.key, r_best_q.low}) begin
        r_best_q <= '{key: r_price_q.key, low: price_low, path: r_price_q.path};
      end
    end
  end

  // absent values leave as 255
  always_comb begin
    column.q_cost = kl_cost_t'(q_best_q.key == '1 ? key_t'(COST_MAX) : q_best_q.key);
    column.q_path = q_best_q.path;
    column.c1 = kl_cost_t'(own_c1_q == '1 ? key_t'(COST_MAX) : own_c1_q);
    column.e1 = own_e1_q;
    column.c2 = kl_cost_t'(own_c2_q == '1 ? key_t'(COST_MAX) : own_c2_q);
    column.r_cost = kl_cost_t'(r_best_q.key == '1 ? key_t'(COST_MAX) : r_best_q.key);
    column.r_path = r_best_q.path;
  end

endmodule
