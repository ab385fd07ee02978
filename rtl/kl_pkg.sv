// Shared configuration, types and constant functions of Klatovy-LDPC
package kl_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned lanes;
    int unsigned gf_bits;
    int unsigned gf_poly;
    int unsigned msg_len;
    int unsigned cost_bits;
    int unsigned llr_in_bits;
    int unsigned llr_bits;
    int unsigned max_z;
    int unsigned max_nb;
    int unsigned max_mb;
    int unsigned max_n;
    int unsigned max_col_weight;
    int unsigned min_row_weight;
    int unsigned max_row_weight;
    int unsigned ems_max_row_weight;
    int unsigned codes;
    int unsigned harq_slots;
    int unsigned max_iter;
    int unsigned jobs;
    int unsigned llr_contexts;
    int unsigned dec_slots;
    int unsigned row_stores;
    int unsigned tems_out_delay;
    int unsigned n_op;
    int unsigned ecn_cycles;
    int unsigned max_e;
    int unsigned max_cost_e;
    int unsigned rings;
    int unsigned axi_addr_bits;
    int unsigned axi_data_bits;
    int unsigned axi_id_bits;
    int unsigned axi_max_reads;
    int unsigned axi_max_writes;
    int unsigned axi_max_burst;
    int unsigned axil_addr_bits;
    int unsigned hist_count_bits;
  } kl_cfg_t;

  localparam kl_cfg_t KL_CFG = '{
    lanes:          16,
    gf_bits:        6,
    gf_poly:        'h43,
    msg_len:        16,
    cost_bits:      8,
    llr_in_bits:    6,
    llr_bits:       8,
    max_z:          64,
    max_nb:         24,
    max_mb:         12,
    max_n:          384,
    max_col_weight: 3,
    min_row_weight: 3,
    max_row_weight: 24,
    ems_max_row_weight: 12,
    codes:          16,
    harq_slots:     32,
    max_iter:       30,
    jobs:           8,
    llr_contexts:   3,
    dec_slots:      2,
    row_stores:     3,
    tems_out_delay: 91,
    n_op:           16,
    ecn_cycles:     19,
    max_e:          9216,
    max_cost_e:     1536,
    rings:          4,
    axi_addr_bits:  64,
    axi_data_bits:  128,
    axi_id_bits:    4,
    axi_max_reads:  8,
    axi_max_writes: 4,
    axi_max_burst:  16,
    axil_addr_bits: 12,
    hist_count_bits: 32
  };

  // Widths of the default build
  localparam int unsigned LANES = KL_CFG.lanes;
  localparam int unsigned GF_BITS = KL_CFG.gf_bits;
  localparam int unsigned GF_SIZE = 1 << GF_BITS;
  localparam int unsigned MSG_LEN = KL_CFG.msg_len;
  localparam int unsigned COST_BITS = KL_CFG.cost_bits;
  localparam int unsigned COST_MAX = (1 << COST_BITS) - 1;
  localparam int unsigned LLR_IN_BITS = KL_CFG.llr_in_bits;
  localparam int unsigned LLR_BITS = KL_CFG.llr_bits;
  localparam int unsigned LLR_MAX = (1 << (LLR_BITS - 1)) - 1;
  localparam int unsigned FOUND_BITS = $clog2(MSG_LEN + 1);
  localparam int unsigned BEAT_BITS = $clog2(MSG_LEN);
  localparam int unsigned MAX_Z = KL_CFG.max_z;
  localparam int unsigned MAX_NB = KL_CFG.max_nb;
  localparam int unsigned MAX_MB = KL_CFG.max_mb;
  localparam int unsigned MAX_N = KL_CFG.max_n;
  localparam int unsigned MAX_K = 5 * MAX_N / 6;
  localparam int unsigned MAX_COL_WEIGHT = KL_CFG.max_col_weight;
  localparam int unsigned MAX_ENTRIES = MAX_COL_WEIGHT * MAX_NB;
  localparam int unsigned MAX_RW = KL_CFG.max_row_weight;
  localparam int unsigned EMS_MAX_RW = KL_CFG.ems_max_row_weight;
  localparam int unsigned CODES = KL_CFG.codes;
  localparam int unsigned HARQ_SLOTS = KL_CFG.harq_slots;
  localparam int unsigned MAX_BUF_LEN = GF_BITS * MAX_N;
  localparam int unsigned JOBS = KL_CFG.jobs;
  localparam int unsigned CONTEXTS = KL_CFG.llr_contexts;
  localparam int unsigned DEC_SLOTS = KL_CFG.dec_slots;
  localparam int unsigned RINGS = KL_CFG.rings;
  localparam int unsigned ADDR_BITS = KL_CFG.axi_addr_bits;
  localparam int unsigned DATA_BITS = KL_CFG.axi_data_bits;
  localparam int unsigned DATA_BYTES = DATA_BITS / 8;
  localparam int unsigned ID_BITS = KL_CFG.axi_id_bits;
  localparam int unsigned AXIL_ADDR_BITS = KL_CFG.axil_addr_bits;
  localparam int unsigned WORDS_PER_COL = MAX_Z / LANES;

  localparam int unsigned ROW_BITS = $clog2(MAX_MB);
  localparam int unsigned COL_BITS = $clog2(MAX_NB);
  localparam int unsigned SHIFT_BITS = $clog2(MAX_Z);
  localparam int unsigned ENTRY_BITS = $clog2(MAX_ENTRIES);
  localparam int unsigned RW_BITS = $clog2(MAX_RW + 1);
  localparam int unsigned ITER_BITS = $clog2(KL_CFG.max_iter + 1);
  localparam int unsigned JOB_BITS = $clog2(JOBS);
  localparam int unsigned CTX_BITS = $clog2(CONTEXTS);
  localparam int unsigned SLOT_BITS = $clog2(HARQ_SLOTS);
  localparam int unsigned CODE_BITS = $clog2(CODES);
  localparam int unsigned RING_BITS = $clog2(RINGS);
  localparam int unsigned SYM_IDX_BITS = $clog2(MAX_N);
  localparam int unsigned BUF_BITS = $clog2(MAX_BUF_LEN);
  localparam int unsigned E_BITS = $clog2(KL_CFG.max_e + 1);
  localparam int unsigned MAX_COST_E = KL_CFG.max_cost_e;
  localparam int unsigned COST_VN_BITS = GF_SIZE * COST_BITS;
  localparam int unsigned DMA_LEN_BITS = $clog2(GF_SIZE * MAX_COST_E + 1);
  localparam int unsigned WEIGHT_BITS = $clog2(MAX_MB * MAX_Z + 1);
  localparam int unsigned TAG_BITS = 16;
  localparam int unsigned PASS_TAG_BITS = 4;
  localparam int unsigned HIST_BINS = 32;
  localparam int unsigned HIST_BIN_BITS = $clog2(HIST_BINS);
  localparam int unsigned HIST_FAIL_BIN = HIST_BINS - 1;
  localparam int unsigned HIST_RESERVED_BIN = 0;

  // Register reset values
  localparam int unsigned CNP_OFFSET_DEFAULT = 3;
  localparam int unsigned DEF_ITER_DEFAULT = 10;

  // Fixed latencies of the decoder datapath, in cycles from the first input beat to the first output beat
  localparam int unsigned INTR_LATENCY = 2;
  localparam int unsigned VNU_MSG_LATENCY = 24;
  localparam int unsigned VNU_DEC_LATENCY = 24;
  localparam int unsigned PERM_LATENCY = 2;

  // Field and message types
  typedef logic [GF_BITS-1:0] kl_sym_t;
  typedef logic [COST_BITS-1:0] kl_cost_t;
  typedef logic [FOUND_BITS-1:0] kl_found_t;
  typedef logic signed [LLR_BITS-1:0] kl_llr_t;
  typedef logic signed [LLR_IN_BITS-1:0] kl_llr_in_t;

  typedef struct packed {
    kl_sym_t  sym;
    kl_cost_t cost;
  } kl_pair_t;

  // pair[0] is the most reliable entry and always has cost 0
  typedef struct packed {
    kl_pair_t [MSG_LEN-1:0] pair;
    kl_found_t              found;
  } kl_msg_t;

  // Soft LLRs of one variable node, llr[i] belongs to bit i of the symbol
  typedef kl_llr_t [GF_BITS-1:0] kl_vn_llr_t;

  // Lockstep control of the 16 lanes, one beat per cycle
  typedef struct packed {
    logic                     valid;
    logic [BEAT_BITS-1:0]     beat;
    logic [RW_BITS-1:0]       edge_idx;
    logic [RW_BITS-1:0]       dc;
    logic [PASS_TAG_BITS-1:0] tag;
  } kl_lane_ctl_t;

  typedef kl_pair_t [LANES-1:0] kl_lane_pairs_t;
  typedef kl_cost_t [LANES-1:0][3:0] kl_lane_costs_t;

  // Symbol costs of one variable node, cost[a] belongs to label a
  typedef kl_cost_t [GF_SIZE-1:0] kl_vn_cost_t;

  // Check-node kind of a code, EMS after reset
  typedef enum logic {
    KL_CNP_EMS  = 1'b0,
    KL_CNP_TEMS = 1'b1
  } kl_cnp_kind_t;

  // Code table
  typedef struct packed {
    logic [ROW_BITS-1:0]   row;
    logic [COL_BITS-1:0]   col;
    logic [SHIFT_BITS-1:0] shift;
    kl_sym_t               coef;
  } kl_entry_t;

  // Message half of an edge: A in the column's lowest block row, B in the next, C in a third
  typedef enum logic [1:0] {
    KL_HALF_A = 2'd0,
    KL_HALF_B = 2'd1,
    KL_HALF_C = 2'd2
  } kl_half_t;

  // Computed by the commit for every entry. other_lo and other_hi are the block rows of the
  // column's other entries, lower row first; a weight-2 column has other_hi equal to other_lo.
  typedef struct packed {
    kl_half_t            half;
    logic                three;
    logic [ROW_BITS-1:0] other_lo;
    logic [ROW_BITS-1:0] other_hi;
  } kl_entry_link_t;

  typedef struct packed {
    logic                                 valid;
    logic [$clog2(MAX_Z+1)-1:0]           z;
    logic [COL_BITS:0]                    nb;
    logic [ROW_BITS:0]                    mb;
    logic [ENTRY_BITS:0]                  entries;
    logic [SYM_IDX_BITS-1:0]              punct;
    logic [SYM_IDX_BITS-1:0]              shorten;
    logic [3:0][BUF_BITS-1:0]             k0;
    logic [BUF_BITS:0]                    buf_len;
    logic [MAX_MB-1:0][RW_BITS-1:0]       row_weight;
    logic [MAX_MB-1:0][GF_BITS-1:0]       weight;
    kl_sym_t                              closing;
    kl_cnp_kind_t                         cnp_kind;
    logic                                 offset_en;
    kl_cost_t                             offset;
    // k0 div 6 of each RV, and whether k0 mod 6 is 0
    logic [3:0]                           k0_aligned;
    logic [3:0][SYM_IDX_BITS-1:0]         k0_sym;
  } kl_code_t;

  typedef kl_code_t [CODES-1:0] kl_code_table_t;

  typedef struct packed {
    logic [CODE_BITS-1:0]  code;
    logic [ENTRY_BITS-1:0] index;
  } kl_entry_req_t;

  typedef struct packed {
    kl_entry_t      entry;
    kl_entry_link_t link;
  } kl_entry_rsp_t;

  // Completion status, as written into the completion record
  typedef enum logic [3:0] {
    KL_ST_OK          = 4'd0,
    KL_ST_DECODE_FAIL = 4'd1,
    KL_ST_BAD_DESC    = 4'd2,
    KL_ST_BAD_CODE    = 4'd3,
    KL_ST_DESC_ERR    = 4'd4,
    KL_ST_READ_ERR    = 4'd5,
    KL_ST_WRITE_ERR   = 4'd6,
    KL_ST_ABORTED     = 4'd7,
    KL_ST_FLUSHED     = 4'd8
  } kl_status_t;

  typedef enum logic [1:0] {
    KL_OP_DECODE = 2'd0,
    KL_OP_ENCODE = 2'd1,
    KL_OP_COSTS  = 2'd2
  } kl_op_t;

  typedef logic [ADDR_BITS-1:0] kl_addr_t;
  typedef logic [JOB_BITS-1:0] kl_job_t;

  // DMA clients
  typedef struct packed {
    kl_addr_t                addr;
    logic [DMA_LEN_BITS-1:0] len;
    kl_job_t                 job;
  } kl_dma_req_t;

  typedef struct packed {
    logic [DATA_BITS-1:0]          data;
    logic [$clog2(DATA_BYTES):0]   count;
    logic                          last;
    logic                          err;
    kl_job_t                       job;
  } kl_dma_rdata_t;

  typedef struct packed {
    logic [DATA_BITS-1:0] data;
    logic                 last;
  } kl_dma_wdata_t;

  typedef struct packed {
    kl_job_t job;
    logic    err;
  } kl_dma_wrsp_t;

  localparam int unsigned DMA_RD_CLIENTS = 3;
  localparam int unsigned DMA_WR_CLIENTS = 3;
  localparam int unsigned DMA_RD_DESC = 0;
  localparam int unsigned DMA_RD_LLR = 1;
  localparam int unsigned DMA_RD_INFO = 2;
  localparam int unsigned DMA_WR_CPL = 0;
  localparam int unsigned DMA_WR_DEC = 1;
  localparam int unsigned DMA_WR_ENC = 2;

  // Jobs between kl_jobq and the pipeline
  typedef struct packed {
    logic                 valid;
    kl_job_t              job;
  } kl_abort_t;

  typedef struct packed {
    logic                 valid;
    logic [SLOT_BITS-1:0] slot;
  } kl_slot_inv_t;

  typedef struct packed {
    kl_job_t              job;
    logic [CODE_BITS-1:0] code;
    logic [1:0]           rv;
    logic [SLOT_BITS-1:0] slot;
    logic                 combine;
    logic                 costs;
    logic [CTX_BITS-1:0]  ctx;
    kl_addr_t             in_addr;
    logic [E_BITS-1:0]    e_bits;
  } kl_load_req_t;

  typedef struct packed {
    kl_job_t              job;
    logic [CTX_BITS-1:0]  ctx;
    kl_status_t           status;
    logic                 combined;
    logic                 added;
  } kl_load_rsp_t;

  typedef struct packed {
    kl_job_t              job;
    logic [CODE_BITS-1:0] code;
    logic [CTX_BITS-1:0]  ctx;
    logic [ITER_BITS-1:0] iter_limit;
    kl_cost_t             offset;
    kl_addr_t             out_addr;
  } kl_dec_req_t;

  typedef struct packed {
    logic                 valid;
    logic [CTX_BITS-1:0]  ctx;
  } kl_ctx_free_t;

  // Information symbols leave kl_layer 16 per beat in symbol order
  typedef struct packed {
    kl_job_t                  job;
    kl_addr_t                 out_addr;
    logic [SYM_IDX_BITS-1:0]  info_syms;
    logic                     write;
    kl_status_t               status;
    logic [ITER_BITS-1:0]     iters;
    logic [WEIGHT_BITS-1:0]   weight;
  } kl_unload_req_t;

  typedef struct packed {
    kl_sym_t [LANES-1:0] sym;
    logic                last;
  } kl_sym_beat_t;

  typedef struct packed {
    kl_job_t                job;
    kl_status_t             status;
    logic [ITER_BITS-1:0]   iters;
    logic [WEIGHT_BITS-1:0] weight;
  } kl_dec_rsp_t;

  typedef struct packed {
    kl_job_t              job;
    logic [CODE_BITS-1:0] code;
    logic [1:0]           rv;
    kl_addr_t             in_addr;
    kl_addr_t             out_addr;
    logic [E_BITS-1:0]    e_bits;
  } kl_enc_req_t;

  // Codeword handed from kl_enc to the transmit path, err set after a failed fetch
  typedef struct packed {
    kl_job_t              job;
    logic [CODE_BITS-1:0] code;
    logic [1:0]           rv;
    kl_addr_t             out_addr;
    logic [E_BITS-1:0]    e_bits;
    logic                 err;
  } kl_cw_hdr_t;

  typedef struct packed {
    kl_job_t    job;
    kl_status_t status;
  } kl_enc_rsp_t;

  // LLR context write, 16 VNs t = 16 * word + lane of one block column
  typedef struct packed {
    logic [CTX_BITS-1:0]           ctx;
    logic [COL_BITS-1:0]           col;
    logic [$clog2(WORDS_PER_COL)-1:0] word;
    kl_vn_llr_t [LANES-1:0]        llr;
  } kl_ctx_wr_t;

  // Symbol-cost context write, the 64 costs of VN t = 16 * word + lane of one block column
  typedef struct packed {
    logic [CTX_BITS-1:0]              ctx;
    logic [COL_BITS-1:0]              col;
    logic [$clog2(WORDS_PER_COL)-1:0] word;
    logic [BEAT_BITS-1:0]             lane;
    kl_vn_cost_t                      cost;
  } kl_cost_wr_t;

  // Start of a context load, ahead of its first write. It tags the context with the kind of
  // its contents, and for symbol costs marks every VN of the context unwritten.
  typedef struct packed {
    logic                valid;
    logic [CTX_BITS-1:0] ctx;
    logic                costs;
  } kl_ctx_start_t;

  // Decode outcomes counted by kl_hist, one event per record of an OK or DECODE_FAIL decode.
  // added is set when the load added onto a valid slot, clear when it copied into the slot.
  typedef struct packed {
    logic [CODE_BITS-1:0] code;
    logic                 fail;
    logic [ITER_BITS-1:0] iters;
    logic                 added;
  } kl_hist_event_t;

  typedef enum logic [1:0] {
    KL_HIST_ALL   = 2'd0,
    KL_HIST_FIRST = 2'd1,
    KL_HIST_ADDED = 2'd2
  } kl_hist_filter_t;

  // HIST_CTRL as kl_regs holds it; read_clear travels with each window read instead
  typedef struct packed {
    logic       enable;
    logic [1:0] filter;
  } kl_hist_ctrl_t;

  typedef struct packed {
    logic [CODE_BITS-1:0]     code;
    logic [HIST_BIN_BITS-1:0] bin;
    logic                     clear;
  } kl_hist_rd_req_t;

  typedef struct packed {
    logic [31:0] count;
  } kl_hist_rd_rsp_t;

  // Descriptor and completion record as they sit in memory
  typedef struct packed {
    logic [63:0]          reserved3;
    kl_addr_t             out_addr;
    kl_addr_t             in_addr;
    logic [15:0]          e_bits;
    logic [10:0]          reserved1;
    logic [4:0]           iter_limit;
    logic [1:0]           reserved0;
    logic                 combine;
    logic [4:0]           slot;
    logic [1:0]           rv;
    logic [3:0]           code;
    logic [1:0]           op;
    logic [15:0]          tag;
  } kl_desc_t;

  typedef struct packed {
    logic                 phase;
    logic [30:0]          reserved3;
    logic [15:0]          reserved2;
    logic [15:0]          weight;
    logic [10:0]          reserved1;
    logic [4:0]           iters;
    logic [15:0]          index;
    logic [7:0]           status;
    logic [4:0]           reserved0;
    logic                 combined;
    logic [1:0]           ring;
    logic [15:0]          tag;
  } kl_cpl_t;

  // GF(64) tables, alpha is x and the field polynomial is gf_poly
  function automatic kl_sym_t kl_gf_exp(int unsigned power);
    int unsigned value;
    value = 1;
    for (int unsigned step = 0; step < power % (GF_SIZE - 1); step++) begin
      value = value << 1;
      if (value >= GF_SIZE) value = value ^ KL_CFG.gf_poly;
    end
    return kl_sym_t'(value);
  endfunction

  function automatic kl_sym_t kl_gf_log(kl_sym_t symbol);
    for (int unsigned power = 0; power < GF_SIZE - 1; power++) begin
      if (kl_gf_exp(power) == symbol) return kl_sym_t'(power);
    end
    return '0;
  endfunction

  // CNP output schedule. Cycle 0 is the first input beat of the row, edge k arrives in
  // beats 16k to 16k+15, and the result is the cycle of beat 0 of output edge_idx.
  function automatic int unsigned kl_cnp_out_start(int unsigned dc, int unsigned edge_idx);
    int unsigned ecn;
    int unsigned ready_f [MAX_RW];
    int unsigned ready_b [MAX_RW];
    int unsigned ready_out [MAX_RW];
    int unsigned merge_done;
    int unsigned start;
    int unsigned last_slot;

    ecn = KL_CFG.ecn_cycles;
    for (int unsigned k = 0; k < MAX_RW; k++) begin
      ready_f[k] = 0;
      ready_b[k] = 0;
      ready_out[k] = 0;
    end

    // forward chain
    ready_f[0] = MSG_LEN;
    for (int unsigned k = 1; k + 1 < dc; k++) begin
      ready_f[k] = 2 * MSG_LEN + ecn * k;
    end

    // backward chain
    ready_b[dc-1] = MSG_LEN * dc;
    for (int unsigned k = 1; k + 1 < dc; k++) begin
      ready_b[k] = MSG_LEN * dc + ecn * (dc - 1 - k);
    end

    // merges, one step behind the backward chain
    merge_done = 0;
    for (int unsigned k = dc - 2; k >= 1; k--) begin
      start = merge_done;
      if (ready_f[k-1] > start) start = ready_f[k-1];
      if (ready_b[k+1] > start) start = ready_b[k+1];
      merge_done = start + ecn;
      ready_out[k] = merge_done;
    end
    ready_out[dc-1] = ready_f[dc-2];
    ready_out[0] = ready_b[1];

    // The outputs leave back to back in descending edge order, on 16-cycle boundaries.
    // Edge k leaves 16k cycles before edge 0, so edge 0 takes the first boundary at which
    // every edge's result is ready. Results that come every 19 cycles wait in the output
    // buffer, and the port carries a row of weight dc in 16 dc cycles.
    last_slot = 0;
    for (int unsigned k = 0; k < dc; k++) begin
      int unsigned earliest;
      earliest = ((ready_out[k] + MSG_LEN * k + MSG_LEN - 1) / MSG_LEN) * MSG_LEN;
      if (earliest > last_slot) last_slot = earliest;
    end
    return last_slot - MSG_LEN * edge_idx;
  endfunction

  // T-EMS output schedule, cycle 0 being the row's first input beat. The edges leave back
  // to back in ascending order, the first tems_out_delay cycles after the last input beat.
  function automatic int unsigned kl_tems_out_start(int unsigned dc, int unsigned edge_idx);
    return MSG_LEN * dc + KL_CFG.tems_out_delay + MSG_LEN * edge_idx;
  endfunction

  // Output start of an edge for either kind
  function automatic int unsigned kl_kind_out_start(kl_cnp_kind_t kind, int unsigned dc,
                                                    int unsigned edge_idx);
    return kind == KL_CNP_TEMS ? kl_tems_out_start(dc, edge_idx) : kl_cnp_out_start(dc, edge_idx);
  endfunction

endpackage
