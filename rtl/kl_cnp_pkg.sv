// Commands and row store shapes shared by the check-node scheduler and processors
package kl_cnp_pkg;
  import kl_pkg::*;

  /* verilator lint_off UNUSEDPARAM */  // each module that imports this package uses some of it

  localparam int unsigned ROW_STORES = KL_CFG.row_stores;
  localparam int unsigned STORE_BITS = $clog2(ROW_STORES);
  localparam int unsigned STORE_SLOTS = 1 << STORE_BITS;

  // Row store RAMs. The backward RAM holds m_1 to m_(dc-2), the merge RAM holds f_0 to f_(dc-3).
  localparam int unsigned BWD_SLOTS = EMS_MAX_RW - 2;
  localparam int unsigned MERGE_SLOTS = EMS_MAX_RW - 2;
  localparam int unsigned BWD_WORDS = ROW_STORES * BWD_SLOTS;
  localparam int unsigned MERGE_WORDS = ROW_STORES * MERGE_SLOTS;
  localparam int unsigned BWD_ADDR_BITS = $clog2(BWD_WORDS);
  localparam int unsigned MERGE_ADDR_BITS = $clog2(MERGE_WORDS);

  // Occupancy bounds of the fixed schedule at the default configuration, checked by assertions
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned OUT_BUF_DEPTH = 2;
  localparam int unsigned OUT_BUF_BITS = $clog2(OUT_BUF_DEPTH);

  typedef kl_pair_t [MSG_LEN-1:0] kl_pairs_t;
  localparam int unsigned PAIRS_BITS = $bits(kl_pairs_t);
  /* verilator lint_on UNUSEDPARAM */

  typedef enum logic [1:0] {
    MERGE_V_BWD,
    MERGE_V_IN,
    MERGE_V_TAIL
  } kl_merge_v_e;

  typedef enum logic [1:0] {
    OUT_FWD,
    OUT_MERGE,
    OUT_BUF
  } kl_out_src_e;

  // Actions of one cycle, registered in every lane before use
  typedef struct packed {
    logic                       fwd_start;
    logic                       fwd_first;
    kl_cost_t                   fwd_offset;
    logic                       bwd_rd;
    logic [BWD_ADDR_BITS-1:0]   bwd_rd_addr;
    logic                       bwd_start;
    logic                       bwd_first;
    kl_cost_t                   bwd_offset;
    logic                       merge_rd;
    logic [MERGE_ADDR_BITS-1:0] merge_rd_addr;
    logic                       merge_start;
    logic                       merge_u_fwd;
    kl_merge_v_e                merge_v;
    kl_cost_t                   merge_offset;
    logic                       merge_wr;
    logic [MERGE_ADDR_BITS-1:0] merge_wr_addr;
    logic                       buf_wr_merge;
    logic [OUT_BUF_BITS-1:0]    buf_merge_entry;
    logic                       buf_wr_bwd;
    logic [OUT_BUF_BITS-1:0]    buf_bwd_entry;
    logic                       out_load;
    kl_out_src_e                out_src;
    logic [OUT_BUF_BITS-1:0]    out_entry;
  } kl_cnp_cmd_t;

  // Writes of an input message on its last beat
  typedef struct packed {
    logic                       fifo_push;
    logic                       bwd_wr;
    logic [BWD_ADDR_BITS-1:0]   bwd_wr_addr;
    logic                       merge_wr;
    logic [MERGE_ADDR_BITS-1:0] merge_wr_addr;
    logic                       tail;
  } kl_cnp_in_cmd_t;

  // Ready times of a row, in cycles from its first input beat. An ECN operation that the
  // schedule starts at S loads its operands at S - 1.
  function automatic int unsigned kl_cnp_fwd_ready(int unsigned ecn, int unsigned k);
    return k == 0 ? MSG_LEN : 2 * MSG_LEN + ecn * k;
  endfunction

  function automatic int unsigned kl_cnp_merge_begin(int unsigned ecn, int unsigned dc);
    int unsigned last_fwd;
    last_fwd = kl_cnp_fwd_ready(ecn, dc - 3);
    return last_fwd > MSG_LEN * dc ? last_fwd : MSG_LEN * dc;
  endfunction

  // A row holds its store until its last output beat has left
  function automatic int unsigned kl_cnp_life(int unsigned dc);
    return kl_cnp_out_start(dc, 0) + MSG_LEN;
  endfunction

  // A T-EMS row holds the output port until its last output beat has left
  function automatic int unsigned kl_tems_life(int unsigned dc);
    return kl_tems_out_start(dc, dc - 1) + MSG_LEN;
  endfunction

  // Width of the row store ages of a build
  function automatic int unsigned kl_cnp_time_bits(int unsigned min_dc, int unsigned max_dc,
                                                   int unsigned lead);
    int unsigned longest;
    longest = 0;
    for (int unsigned dc = min_dc; dc <= max_dc; dc++) begin
      if (kl_cnp_life(dc) > longest) longest = kl_cnp_life(dc);
    end
    return $clog2(lead + longest + 4);
  endfunction

  // Width of the busy counts of the shared input and output ports, which also cover
  // T-EMS rows
  function automatic int unsigned kl_cnp_port_bits(int unsigned min_dc, int unsigned ems_max_dc,
                                                   int unsigned max_dc, int unsigned lead);
    int unsigned longest;
    longest = 0;
    for (int unsigned dc = min_dc; dc <= ems_max_dc; dc++) begin
      if (kl_cnp_life(dc) > longest) longest = kl_cnp_life(dc);
    end
    for (int unsigned dc = min_dc; dc <= max_dc; dc++) begin
      if (kl_tems_life(dc) > longest) longest = kl_tems_life(dc);
    end
    return $clog2(lead + longest + 4);
  endfunction

  function automatic logic [BWD_ADDR_BITS-1:0] kl_bwd_addr(logic [STORE_BITS-1:0] store,
                                                           logic [RW_BITS-1:0] index);
    return BWD_ADDR_BITS'(store) * BWD_ADDR_BITS'(BWD_SLOTS) + BWD_ADDR_BITS'(index);
  endfunction

  function automatic logic [MERGE_ADDR_BITS-1:0] kl_merge_addr(logic [STORE_BITS-1:0] store,
                                                               logic [RW_BITS-1:0] index);
    return MERGE_ADDR_BITS'(store) * MERGE_ADDR_BITS'(MERGE_SLOTS) + MERGE_ADDR_BITS'(index);
  endfunction

  // Message rules: distinct symbols, costs never decrease, found 1 to 16, and the
  // fillers are the lowest symbols outside the real entries, in ascending order, at one cost.
  function automatic logic kl_msg_ok(kl_msg_t msg);
    logic [GF_SIZE-1:0] all_mask;
    logic [GF_SIZE-1:0] real_mask;
    logic ok;
    ok = msg.found != '0 && msg.found <= FOUND_BITS'(MSG_LEN);
    all_mask = '0;
    real_mask = '0;
    for (int unsigned index = 0; index < MSG_LEN; index++) begin
      ok = ok && !all_mask[msg.pair[index].sym];
      all_mask[msg.pair[index].sym] = 1'b1;
      if (index < msg.found) real_mask[msg.pair[index].sym] = 1'b1;
      if (index > 0) ok = ok && msg.pair[index].cost >= msg.pair[index-1].cost;
      if (index > msg.found) ok = ok && msg.pair[index].cost == msg.pair[index-1].cost;
    end
    // a filler's rank among the unused symbols is its distance from the last real entry
    for (int unsigned index = 0; index < MSG_LEN; index++) begin
      if (index >= msg.found) begin
        ok = ok && $countones(~real_mask & ((GF_SIZE'(1) << msg.pair[index].sym) - 1'b1)) ==
            int'(index) - int'(msg.found);
      end
    end
    return ok;
  endfunction

endpackage
