// Types, command word and fixed schedule of the trellis-EMS engine
package kl_tems_pkg;
  import kl_pkg::*;

  /* verilator lint_off UNUSEDPARAM */  // each module that imports this package uses some of it

  localparam int unsigned MINIMA = 3;
  localparam int unsigned DEVIATIONS = GF_SIZE - 1;
  localparam int unsigned SCAN_STEPS = GF_SIZE - 1;
  localparam int unsigned DIM_BITS = $clog2(GF_BITS);
  localparam int unsigned EDGE_BITS = RW_BITS;

  // An edge that no row has, used for an absent deviation or path end
  localparam logic [EDGE_BITS-1:0] NO_EDGE = '1;

  // Row cycles of the engine, counted from the row's first input beat. The minima
  // table takes its last write two cycles after the last beat, and the extra column
  // needs three cycles past its 63 steps.
  localparam int unsigned RMW_CYCLES = 2;
  localparam int unsigned SCAN_TAIL = 3;

  // Output pipeline, from the first read of an edge to its first pair at the port.
  // The sort, merge and stream stages are those of kl_vnu_sort4 and kl_vnu_top16, and
  // kl_tems_out checks them in simulation against the pairs that leave.
  localparam int unsigned SELECT_STAGES = 3;
  localparam int unsigned SORT_STAGES = 2;
  localparam int unsigned MERGE_STAGES = GF_SIZE / 4;
  localparam int unsigned STREAM_STAGES = 2;
  localparam int unsigned OUT_STAGES = SELECT_STAGES + SORT_STAGES + MERGE_STAGES + STREAM_STAGES;

  // Commands of the sequencer run this many cycles ahead of the lanes
  localparam int unsigned CMD_AHEAD = 2;
  /* verilator lint_on UNUSEDPARAM */

  typedef logic [EDGE_BITS-1:0] kl_tems_edge_t;

  typedef struct packed {
    kl_cost_t      cost;
    kl_tems_edge_t edge_idx;
  } kl_tems_deviation_t;

  // Three cheapest deviations of one eta, entry 0 first; entries from count on are absent
  typedef struct packed {
    logic [1:0]                      count;
    kl_tems_deviation_t [MINIMA-1:0] entry;
  } kl_tems_minima_t;

  typedef kl_tems_minima_t [GF_SIZE-1:0] kl_tems_table_t;

  // A cost with one more bit, all ones for an absent value, so that absent compares above every cost
  typedef logic [COST_BITS:0] kl_tems_key_t;

  // Price of a pair in the extra column, path in the order of a and b
  typedef struct packed {
    kl_tems_key_t        key;
    kl_tems_edge_t [1:0] path;
  } kl_tems_price_t;

  // What the output of one eta needs, with absent costs at 255 and absent edges at NO_EDGE
  typedef struct packed {
    kl_cost_t            q_cost;
    kl_tems_edge_t [1:0] q_path;
    kl_cost_t            c1;
    kl_tems_edge_t       e1;
    kl_cost_t            c2;
    kl_cost_t            r_cost;
    kl_tems_edge_t [1:0] r_path;
  } kl_tems_column_t;

  typedef kl_tems_column_t [GF_SIZE-1:0] kl_tems_columns_t;

  // Actions of one row cycle, the same for all lanes and registered in each before use
  typedef struct packed {
    logic                 in_valid;
    logic [BEAT_BITS-1:0] in_beat;
    kl_tems_edge_t        in_edge;
    logic                 in_last;
    logic                 scan_load;
    logic                 scan_swap;
    logic [DIM_BITS-1:0]  scan_dim;
    logic                 scan_price;
    kl_sym_t              scan_eta1;
    logic                 out_load;
    logic                 out_valid;
    kl_tems_edge_t        out_edge;
    logic [BEAT_BITS-1:0] out_group;
    logic                 out_last;
  } kl_tems_cmd_t;

  // Register sets of a row. Each holds the row's data from its first to its last cycle
  // below, and a row may only start when every set is past the previous row's last cycle.
  typedef enum logic [1:0] {
    TEMS_SET_INPUT,
    TEMS_SET_TABLE,
    TEMS_SET_SCAN,
    TEMS_SET_OUT
  } kl_tems_set_e;

  localparam int unsigned TEMS_SETS = 4;

  /* verilator coverage_off */  // constant functions, evaluated at elaboration only
  function automatic int unsigned kl_tems_scan_load(int unsigned dc);
    return MSG_LEN * dc - 1 + RMW_CYCLES;
  endfunction

  function automatic int unsigned kl_tems_out_load(int unsigned dc);
    return kl_tems_scan_load(dc) + SCAN_STEPS + SCAN_TAIL;
  endfunction

  function automatic int unsigned kl_tems_out_read(int unsigned dc, int unsigned edge_idx);
    return kl_tems_out_load(dc) + 1 + MSG_LEN * edge_idx;
  endfunction

  // The value that kl_cfg_t.tems_out_delay must hold
  function automatic int unsigned kl_tems_delay();
    return kl_tems_out_read(0, 0) + OUT_STAGES;
  endfunction

  function automatic int unsigned kl_tems_first(kl_tems_set_e set, int unsigned dc);
    case (set)
      TEMS_SET_INPUT: return 0;
      TEMS_SET_TABLE: return 2;
      TEMS_SET_SCAN: return MSG_LEN * dc;
      default: return kl_tems_out_load(dc) + 1;
    endcase
  endfunction

  function automatic int unsigned kl_tems_last(kl_tems_set_e set, int unsigned dc);
    case (set)
      TEMS_SET_INPUT: return MSG_LEN * dc - 1;
      TEMS_SET_TABLE: return kl_tems_scan_load(dc);
      TEMS_SET_SCAN: return kl_tems_out_load(dc);
      default: return kl_tems_out_load(dc) + MSG_LEN * dc;
    endcase
  endfunction

  // Shortest distance between the first beats of two rows of one weight
  function automatic int unsigned kl_tems_period(int unsigned dc);
    int unsigned period;
    period = 1;
    for (int unsigned set = 0; set < TEMS_SETS; set++) begin
      int unsigned gap;
      gap = kl_tems_last(kl_tems_set_e'(set), dc) + 1 - kl_tems_first(kl_tems_set_e'(set), dc);
      if (gap > period) period = gap;
    end
    return period;
  endfunction

  // Width of a count that spans the lead and the longest row
  function automatic int unsigned kl_tems_time_bits(int unsigned max_dc, int unsigned lead);
    return $clog2(lead + kl_tems_last(TEMS_SET_OUT, max_dc) + 2);
  endfunction
  /* verilator coverage_on */

  // Scan step s (1 to 63) prices eta1 = gray(s), and the scan register moves from gray(s-1)
  // to gray(s) by swapping along the lowest set bit of s
  function automatic kl_sym_t kl_tems_gray(logic [GF_BITS-1:0] step);
    return step ^ (step >> 1);
  endfunction

  function automatic logic [DIM_BITS-1:0] kl_tems_swap_dim(logic [GF_BITS-1:0] step);
    for (int unsigned bit_idx = 0; bit_idx < GF_BITS; bit_idx++) begin
      if (step[bit_idx]) return DIM_BITS'(bit_idx);
    end
    return '0;
  endfunction

endpackage
