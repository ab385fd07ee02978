// Pricing lane of the extra column, shared by two etas with the same top bit. At each scan step
// it gets the list of eta1 and that of eta1 XOR eta for the eta it serves, the low eta while
// eta1 has the top bit clear and the high eta while it is set, and prices the pair once for Q
// and once without the served eta's e1 for R. A step ahead, from the scan register's next
// state, we work out which entries each price takes and register the sums of every two
// entries, so the pricing stage only selects registered sums and compares two of them.
module kl_tems_lane
  import kl_pkg::*;
  import kl_tems_pkg::*;
(
    input  logic            clk,
    input  kl_sym_t         top_bit,
    input  logic            enable,
    input  logic            price,
    input  kl_sym_t         next_eta1,
    input  kl_tems_edge_t   low_e1,
    input  kl_tems_edge_t   high_e1,
    /* verilator lint_off UNUSEDSIGNAL */  // the current lists give only their edges
    input  kl_tems_minima_t list1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kl_tems_minima_t low_list,
    input  kl_tems_minima_t high_list,
    input  kl_tems_minima_t next_list1,
    input  kl_tems_minima_t next_low_list,
    input  kl_tems_minima_t next_high_list,
    output kl_tems_price_t  q_price,
    output kl_tems_price_t  r_price
);

  // Keep the lane a class of its own in Verilator. Flattened, the lanes of a CNP
  // made its C++ model too large to build for coverage.
  /* verilator no_inline_module */

  // A two-bit position can address a fourth entry, which no pick reaches. The tables below
  // get four entries, the last absent, so no read passes the end of an array.
  localparam int unsigned Slots = 4;

  // Positions of the first two entries of a list that are not on the dropped edge
  typedef struct packed {
    logic [1:0] first;
    logic [1:0] second;
  } pick_t;

  // Entries that a price takes, split when the first entries of the two lists are on different edges
  typedef struct packed {
    logic  split;
    pick_t pick1;
    pick_t pick2;
  } choice_t;

  localparam kl_tems_price_t Absent = '{key: '1, path: '{NO_EDGE, NO_EDGE}};
  localparam pick_t Head = '{first: 2'd0, second: 2'd1};

  logic next_high;
  kl_tems_minima_t next_list2;
  kl_tems_edge_t next_e1;
  logic high_q;
  /* verilator lint_off UNUSEDSIGNAL */
  kl_tems_minima_t list2;
  /* verilator lint_on UNUSEDSIGNAL */
  kl_tems_key_t sum[Slots][Slots];
  kl_tems_edge_t edge1[Slots];
  kl_tems_edge_t edge2[Slots];
  kl_tems_key_t sum_q[Slots][Slots];
  choice_t q_choice_q;
  choice_t r_choice_q;
  kl_tems_price_t q_price_q;
  kl_tems_price_t r_price_q;

  function automatic kl_tems_key_t add_costs(kl_cost_t first, kl_cost_t second);
    logic [COST_BITS:0] total;
    total = {1'b0, first} + {1'b0, second};
    return total[COST_BITS] ? kl_tems_key_t'(COST_MAX) : kl_tems_key_t'(total);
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

  // List 1 is the list of a for the low eta and that of b for the high eta, so an equal cross
  // sum goes to cross1 only for the low eta. An absent price keeps its path, which no output
  // then uses.
  function automatic kl_tems_price_t price_pair(choice_t choice);
    kl_tems_price_t result;
    kl_tems_key_t   cross1;
    kl_tems_key_t   cross2;
    kl_tems_edge_t  first1;
    kl_tems_edge_t  first2;
    cross1 = sum_q[choice.pick1.first][choice.pick2.second];
    cross2 = sum_q[choice.pick1.second][choice.pick2.first];
    first1 = edge1[choice.pick1.first];
    first2 = edge2[choice.pick2.first];
    if (choice.split) begin
      result.key  = sum_q[choice.pick1.first][choice.pick2.first];
      result.path = '{first1, first2};
    end else if ({cross1, high_q} <= {cross2, 1'b0}) begin
      result.key  = cross1;
      result.path = '{first1, edge2[choice.pick2.second]};
    end else begin
      result.key  = cross2;
      result.path = '{edge1[choice.pick1.second], first2};
    end
    return result;
  endfunction

  // served eta of the next step
  assign next_high = (next_eta1 & top_bit) != '0;
  assign next_list2 = next_high ? next_high_list : next_low_list;
  assign next_e1 = next_high ? high_e1 : low_e1;

  // Sums of every two entries of the next step, absent when either is. The third entries
  // together are never priced.
  always_comb begin
    for (int first = 0; first < Slots; first++) begin
      for (int second = 0; second < Slots; second++) begin
        sum[first][second] = '1;
      end
    end
    for (int first = 0; first < MINIMA; first++) begin
      for (int second = 0; second < MINIMA; second++) begin
        if (32'(next_list1.count) > first && 32'(next_list2.count) > second &&
            (first < MINIMA - 1 || second < MINIMA - 1)) begin
          sum[first][second] =
              add_costs(next_list1.entry[first].cost, next_list2.entry[second].cost);
        end
      end
    end
  end

  // Choices and sums of the next step. The entries of sum that are always absent are
  // constants, and synthesis drops their registers.
  always_ff @(posedge clk) begin
    if (enable) begin
      high_q <= next_high;
      q_choice_q <= choose(next_list1.entry, next_list2.entry, Head, Head);
      r_choice_q <= choose(
          next_list1.entry,
          next_list2.entry,
          without(
              next_list1, next_e1
          ),
          without(
              next_list2, next_e1)
      );
      sum_q <= sum;
    end
  end

  // edges of the current step
  assign list2 = high_q ? high_list : low_list;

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

  // pricing
  always_ff @(posedge clk) begin
    if (enable) begin
      q_price_q <= price ? price_pair(q_choice_q) : Absent;
      r_price_q <= price ? price_pair(r_choice_q) : Absent;
    end
  end

  assign q_price = q_price_q;
  assign r_price = r_price_q;

endmodule
