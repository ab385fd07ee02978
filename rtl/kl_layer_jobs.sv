// Job intake of the decoder. A job takes the lowest free decoder slot, and its code's entries are
// read into the slot's own table in row order, each with the half and other rows from the commit.
// The slot decodes once the table is complete, in the kind that its context was loaded with.
module kl_layer_jobs
  import kl_pkg::*;
  import kl_layer_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter type req_t = kl_dec_req_t
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  kl_code_table_t                                  codes,
    output kl_entry_req_t                                   entry_req,
    output logic                                            entry_req_valid,
    input  logic                                            entry_req_ready,
    input  kl_entry_rsp_t                                   entry_rsp,
    input  logic                                            entry_rsp_valid,
    input  req_t                                            dec_req,
    input  logic                                            dec_req_valid,
    output logic                                            dec_req_ready,
    input  logic           [  CONTEXTS-1:0]                 ctx_costs,
    input  logic           [ DEC_SLOTS-1:0]                 slot_idle,
    output logic           [ DEC_SLOTS-1:0]                 slot_load,
    output logic           [ DEC_SLOTS-1:0]                 slot_loaded,
    output kl_slot_cfg_t   [ DEC_SLOTS-1:0]                 slot_cfg,
    input  kl_dslot_t                                       fe_slot,
    input  logic           [ENTRY_BITS-1:0]                 fe_index,
    output kl_link_t                                        fe_link,
    input  kl_dslot_t                                       be_slot,
    input  logic           [ENTRY_BITS-1:0]                 be_index,
    output kl_link_t                                        be_link,
    input  logic           [ DEC_SLOTS-1:0][ENTRY_BITS-1:0] eng_index,
    output kl_link_t       [ DEC_SLOTS-1:0]                 eng_link,
    input  logic           [ DEC_SLOTS-1:0][ENTRY_BITS-1:0] syn_index,
    output kl_link_t       [ DEC_SLOTS-1:0]                 syn_link
);

  localparam int unsigned CountBits = ENTRY_BITS + 1;

  typedef enum logic {
    LOAD_IDLE,
    LOAD_FETCH
  } load_state_e;

  load_state_e state_q;
  kl_dslot_t slot_q;
  kl_dslot_t free_slot;
  logic accept;
  logic [CODE_BITS-1:0] code_q;
  logic [CountBits-1:0] entries_q;
  logic [CountBits-1:0] sent_q;
  logic [CountBits-1:0] received_q;
  logic [ROW_BITS:0] walk_q;
  logic [ENTRY_BITS-1:0] walk_sum_q;
  logic walk_done;
  logic [RW_BITS-1:0] walk_weight;
  logic fetch_done;
  /* verilator lint_off UNUSEDSIGNAL */  // the decoder needs only part of a code's fields
  kl_code_t code;
  /* verilator lint_on UNUSEDSIGNAL */
  kl_link_t arriving;

  kl_link_t [DEC_SLOTS-1:0] fe_slot_link;
  kl_link_t [DEC_SLOTS-1:0] be_slot_link;

  // slot choice
  always_comb begin
    free_slot = '0;
    for (int slot = DEC_SLOTS - 1; slot >= 0; slot--) begin
      if (slot_idle[slot]) free_slot = DSLOT_BITS'(slot);
    end
  end

  assign dec_req_ready = state_q == LOAD_IDLE && |slot_idle;
  assign accept = dec_req_valid && dec_req_ready;
  assign code = codes[dec_req.code];

  // fetch
  assign walk_done = walk_q == (ROW_BITS + 1)'(MAX_MB);
  assign fetch_done = received_q == entries_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= LOAD_IDLE;
      slot_q     <= '0;
      code_q     <= '0;
      entries_q  <= '0;
      sent_q     <= '0;
      received_q <= '0;
      walk_q     <= '0;
      walk_sum_q <= '0;
    end else begin
      case (state_q)
        LOAD_IDLE: begin
          if (accept) begin
            state_q    <= LOAD_FETCH;
            slot_q     <= free_slot;
            code_q     <= dec_req.code;
            entries_q  <= CountBits'(code.entries);
            sent_q     <= '0;
            received_q <= '0;
            walk_q     <= '0;
            walk_sum_q <= '0;
          end
        end
        default: begin
          if (entry_req_valid && entry_req_ready) sent_q <= sent_q + 1'b1;
          if (entry_rsp_valid) received_q <= received_q + 1'b1;
          if (!walk_done) begin
            walk_q <= walk_q + 1'b1;
            walk_sum_q <= walk_sum_q + ENTRY_BITS'(walk_weight);
          end
          if (fetch_done && walk_done) state_q <= LOAD_IDLE;
        end
      endcase
    end
  end

  // row weights summed during the fetch
  assign walk_weight = walk_q < (ROW_BITS + 1)'(MAX_MB) ?
      slot_cfg[slot_q].row_weight[walk_q[ROW_BITS-1:0]] : '0;

  assign entry_req_valid = state_q == LOAD_FETCH && sent_q != entries_q;
  assign entry_req.code = code_q;
  assign entry_req.index = ENTRY_BITS'(sent_q);

  for (genvar slot = 0; slot < DEC_SLOTS; slot++) begin : g_slot_event
    assign slot_load[slot] = accept && free_slot == DSLOT_BITS'(slot);
    assign slot_loaded[slot] = state_q == LOAD_FETCH && fetch_done && walk_done &&
        slot_q == DSLOT_BITS'(slot);
  end

  // slot configuration
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < DEC_SLOTS; slot++) begin
      if (slot_load[slot]) begin
        slot_cfg[slot].job <= dec_req.job;
        slot_cfg[slot].ctx <= dec_req.ctx;
        slot_cfg[slot].costs <= {1'b0, dec_req.ctx} < (CTX_BITS + 1)'(CONTEXTS) ?
            ctx_costs[dec_req.ctx] : 1'b0;
        slot_cfg[slot].iter_limit <= dec_req.iter_limit;
        slot_cfg[slot].offset <= dec_req.offset;
        slot_cfg[slot].kind <= code.cnp_kind;
        slot_cfg[slot].out_addr <= dec_req.out_addr;
        slot_cfg[slot].z <= Z_BITS'(code.z);
        slot_cfg[slot].q <= Q_BITS'(code.z >> BEAT_BITS);
        slot_cfg[slot].nb <= code.nb;
        slot_cfg[slot].mb <= code.mb;
        slot_cfg[slot].row_weight <= code.row_weight;
        slot_cfg[slot].e16 <= E16_BITS'(code.entries) * E16_BITS'(code.z >> BEAT_BITS);
        slot_cfg[slot].info <= SYM_IDX_BITS'(code.shorten);
      end
      if (state_q == LOAD_FETCH && slot_q == DSLOT_BITS'(slot)) begin
        if (!walk_done) slot_cfg[slot].row_base[walk_q[ROW_BITS-1:0]] <= walk_sum_q;
        // info is loaded with S, K follows in the first fetch cycle and info becomes K - S
        // in the second. K waits for the registered code because the product after the
        // code table select misses the clock from the request port.
        if (walk_q == (ROW_BITS + 1)'(0)) begin
          slot_cfg[slot].k <= (SYM_IDX_BITS'(slot_cfg[slot].nb) - SYM_IDX_BITS'(slot_cfg[slot].mb)) *
              SYM_IDX_BITS'(slot_cfg[slot].z);
        end
        if (walk_q == (ROW_BITS + 1)'(1)) begin
          slot_cfg[slot].info <= slot_cfg[slot].k - slot_cfg[slot].info;
        end
      end
    end
  end

  // entry table
  // The column's last entry in layer order is its highest half, C in a weight-3 column.
  always_comb begin
    arriving.col = entry_rsp.entry.col;
    arriving.shift = entry_rsp.entry.shift;
    arriving.coef = entry_rsp.entry.coef;
    arriving.half = entry_rsp.link.half;
    arriving.three = entry_rsp.link.three;
    arriving.other_lo = entry_rsp.link.other_lo;
    arriving.other_hi = entry_rsp.link.other_hi;
    arriving.upper    = entry_rsp.link.three ? entry_rsp.link.half == KL_HALF_C :
        entry_rsp.link.half == KL_HALF_B;
  end

  // entry tables, one array per decoder slot to keep each under the synthesis memory limit
  for (genvar slot = 0; slot < DEC_SLOTS; slot++) begin : g_table
    kl_link_t table_q[MAX_ENTRIES];

    always_ff @(posedge clk) begin
      if (state_q == LOAD_FETCH && entry_rsp_valid && slot_q == DSLOT_BITS'(slot)) begin
        table_q[ENTRY_BITS'(received_q)] <= arriving;
      end
    end

    // The reads sit in always_comb rather than in a function called from assign, because
    // an assign is not woken by a table write while its index holds still.
    always_comb begin
      fe_slot_link[slot] = {1'b0, fe_index} < (ENTRY_BITS + 1)'(MAX_ENTRIES) ? table_q[fe_index] : '0;
      be_slot_link[slot] = {1'b0, be_index} < (ENTRY_BITS + 1)'(MAX_ENTRIES) ? table_q[be_index] : '0;
      eng_link[slot] = {1'b0, eng_index[slot]} < (ENTRY_BITS + 1)'(MAX_ENTRIES) ?
          table_q[eng_index[slot]] : '0;
      syn_link[slot] = {1'b0, syn_index[slot]} < (ENTRY_BITS + 1)'(MAX_ENTRIES) ?
          table_q[syn_index[slot]] : '0;
    end
  end

  assign fe_link = fe_slot_link[fe_slot];
  assign be_link = be_slot_link[be_slot];

`ifndef SYNTHESIS
  // both slots' tables in one array, for the codeword check of kl_layer
  kl_link_t table_view[DEC_SLOTS][MAX_ENTRIES];

  for (genvar slot = 0; slot < DEC_SLOTS; slot++) begin : g_view
    always_comb table_view[slot] = g_table[slot].table_q;
  end
`endif

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n) entry_req_valid && !entry_req_ready |=>
      entry_req_valid && $stable(
      entry_req
  ))
  else $error("kl_layer_jobs: entry request changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      entry_rsp_valid |-> state_q == LOAD_FETCH && received_q < sent_q)
  else $error("kl_layer_jobs: entry response without a request");

  assert property (@(posedge clk) disable iff (!rst_n)
      entry_rsp_valid |-> {1'b0, entry_rsp.entry.col} < (COL_BITS + 1)'(MAX_NB) &&
      {1'b0, entry_rsp.entry.row} < (ROW_BITS + 1)'(MAX_MB))
  else
    $error(
        "kl_layer_jobs: entry at row %0d, column %0d is outside the base matrix",
        entry_rsp.entry.row,
        entry_rsp.entry.col
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      entry_rsp_valid |-> entry_rsp.link.half != KL_HALF_C || entry_rsp.link.three)
  else $error("kl_layer_jobs: entry in half C of a weight-2 column");

  assert property (@(posedge clk) disable iff (!rst_n)
      entry_rsp_valid |-> {1'b0, entry_rsp.link.other_lo} < (ROW_BITS + 1)'(MAX_MB) &&
      {1'b0, entry_rsp.link.other_hi} < (ROW_BITS + 1)'(MAX_MB) &&
      entry_rsp.link.other_lo != entry_rsp.entry.row &&
      entry_rsp.link.other_hi != entry_rsp.entry.row &&
      (entry_rsp.link.three ? entry_rsp.link.other_lo < entry_rsp.link.other_hi :
       entry_rsp.link.other_lo == entry_rsp.link.other_hi))
  else
    $error(
        "kl_layer_jobs: entry at row %0d, column %0d links to rows %0d and %0d",
        entry_rsp.entry.row,
        entry_rsp.entry.col,
        entry_rsp.link.other_lo,
        entry_rsp.link.other_hi
    );

  // the row weights add up to the code's entry count
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == LOAD_FETCH && walk_done |-> CountBits'(walk_sum_q) == entries_q)
  else
    $error(
        "kl_layer_jobs: row weights add up to %0d, the code has %0d entries", walk_sum_q, entries_q
    );
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
