// Symbol-cost load of the receive path. A cost job fetches 64 bytes per
// received symbol and writes each symbol's costs straight into its context,
// with no staging buffer and no HARQ slot. At job start we find the block
// column and index of the first symbol and of symbol P by repeated subtraction,
// and then step and wrap those counters once per symbol.
module kl_ratematch_cost
  import kl_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter type load_req_t = kl_load_req_t,
    parameter type load_rsp_t = kl_load_rsp_t
) (
    input  logic           clk,
    input  logic           rst_n,
    input  kl_code_table_t codes,
    input  load_req_t      job,
    input  logic           job_valid,
    output logic           job_ready,
    /* verilator lint_off SYMRSVDWORD */  // abort is the pipeline's name for the signal
    input  kl_abort_t      abort,
    /* verilator lint_on SYMRSVDWORD */
    output kl_dma_req_t    rd_req,
    output logic           rd_req_valid,
    input  logic           rd_req_ready,
    input  kl_dma_rdata_t  rd_data,
    input  logic           rd_data_valid,
    output logic           rd_data_ready,
    output kl_ctx_start_t  ctx_start,
    input  logic           ctx_start_taken,
    output kl_cost_wr_t    cost_wr,
    output logic           cost_wr_valid,
    input  logic           cost_wr_ready,
    input  logic           cost_wr_idle,
    output load_rsp_t      load_rsp,
    output logic           load_rsp_valid,
    input  logic           load_rsp_ready,
    output logic           busy
);

  localparam int unsigned Bytes = DATA_BITS / 8;
  localparam int unsigned SymbolBytes = GF_SIZE * COST_BITS / 8;
  localparam int unsigned Beats = SymbolBytes / Bytes;
  localparam int unsigned BeatBits = $clog2(Beats);
  localparam int unsigned WordBits = $clog2(WORDS_PER_COL);
  localparam int unsigned IndexBits = WordBits + BEAT_BITS;
  localparam int unsigned SymBits = SYM_IDX_BITS + 1;
  localparam int unsigned CountBits = $clog2(Bytes) + 1;

  typedef logic [SymBits-1:0] sym_t;
  typedef logic [IndexBits-1:0] index_t;

  typedef enum logic [2:0] {
    IDLE,
    LOAD,
    SIZE,
    PLACE,
    WALK,
    FETCH,
    DRAIN,
    RESPOND
  } state_t;

  state_t state_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the code index, slot and kind are not needed after the accept
  load_req_t job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic req_valid_q;
  logic start_pending_q;
  logic aborted_q;
  logic failed_q;
  logic stream_done_q;

  // code geometry in symbols
  /* verilator lint_off UNUSEDSIGNAL */  // the decoder fields of the code are not needed here
  kl_code_t code_q;
  /* verilator lint_on UNUSEDSIGNAL */
  sym_t total_q;
  sym_t info_q;
  sym_t last_sym_q;
  sym_t info_last_q;
  logic [COL_BITS:0] nb_q;
  logic [COL_BITS-1:0] parity_col_q;
  sym_t z_q;
  index_t z_last_q;

  // column walk of the first symbol and of symbol P
  sym_t first_rem_q;
  sym_t punct_rem_q;
  logic [COL_BITS-1:0] first_col_q;
  logic [COL_BITS-1:0] punct_col_q;

  // buffer symbol being gathered and its place in the codeword
  sym_t m_q;
  logic [COL_BITS-1:0] col_q;
  index_t index_q;
  logic [E_BITS-1:0] left_q;

  // four beats make one symbol
  logic [BeatBits-1:0] beat_q;
  logic [Beats-2:0][DATA_BITS-1:0] gather_q;
  logic out_valid_q;
  kl_cost_wr_t out_q;

  logic accept;
  logic abort_hit;
  logic take;
  logic form;
  logic keep;
  logic first_more;
  logic punct_more;
  logic walk_done;

  assign job_ready = state_q == IDLE;
  assign accept = job_valid && job_ready;
  assign abort_hit = abort.valid && abort.job == job_q.job && state_q != IDLE
      && state_q != RESPOND;

  // The last beat of a symbol waits for an empty output register rather than for
  // cost_wr_ready, which keeps the layer's ready off the path into the DMA.
  assign rd_data_ready = state_q == FETCH && !stream_done_q
      && (beat_q != BeatBits'(Beats - 1) || !out_valid_q);
  assign take = rd_data_valid && rd_data_ready;
  assign form = take && !rd_data.err && beat_q == BeatBits'(Beats - 1);
  assign keep = !aborted_q && !abort_hit;

  assign first_more = first_rem_q >= z_q;
  assign punct_more = punct_rem_q >= z_q;
  assign walk_done = state_q == WALK && !first_more && !punct_more && !start_pending_q;

  // the code entry goes into a register first, away from the code table's port
  always_ff @(posedge clk) begin
    if (accept) begin
      code_q <= codes[job.code];
    end
  end

  // beats and the formed symbol
  always_ff @(posedge clk) begin
    if (take && beat_q != BeatBits'(Beats - 1)) begin
      gather_q[beat_q] <= rd_data.data;
    end
    if (form) begin
      out_q.ctx <= job_q.ctx;
      out_q.col <= col_q;
      out_q.word <= index_q[IndexBits-1:BEAT_BITS];
      out_q.lane <= index_q[BEAT_BITS-1:0];
      out_q.cost <= {rd_data.data, gather_q};
    end
  end

  // next place, stepping past the shortened symbols and wrapping at L
  sym_t m_next;
  logic [COL_BITS-1:0] col_next;
  index_t index_next;

  always_comb begin
    if (m_q == last_sym_q) begin
      m_next = '0;
      col_next = punct_col_q;
      index_next = index_t'(punct_rem_q);
    end else if (m_q == info_last_q) begin
      m_next = m_q + 1'b1;
      col_next = parity_col_q;
      index_next = '0;
    end else if (index_q == z_last_q) begin
      m_next = m_q + 1'b1;
      col_next = col_q + 1'b1;
      index_next = '0;
    end else begin
      m_next = m_q + 1'b1;
      col_next = col_q;
      index_next = index_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= IDLE;
      job_q <= '0;
      req_valid_q <= 1'b0;
      start_pending_q <= 1'b0;
      aborted_q <= 1'b0;
      failed_q <= 1'b0;
      stream_done_q <= 1'b0;
      total_q <= '0;
      info_q <= '0;
      last_sym_q <= '0;
      info_last_q <= '0;
      nb_q <= '0;
      parity_col_q <= '0;
      z_q <= '0;
      z_last_q <= '0;
      first_rem_q <= '0;
      punct_rem_q <= '0;
      first_col_q <= '0;
      punct_col_q <= '0;
      m_q <= '0;
      col_q <= '0;
      index_q <= '0;
      left_q <= '0;
      beat_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (abort_hit) begin
        aborted_q <= 1'b1;
      end
      if (rd_req_ready) begin
        req_valid_q <= 1'b0;
      end
      if (start_pending_q && ctx_start_taken) begin
        start_pending_q <= 1'b0;
      end
      if (cost_wr_ready) begin
        out_valid_q <= 1'b0;
      end

      case (state_q)
        IDLE: begin
          if (accept) begin
            state_q <= LOAD;
            job_q <= job;
            req_valid_q <= 1'b1;
            start_pending_q <= 1'b1;
            aborted_q <= 1'b0;
            failed_q <= 1'b0;
            stream_done_q <= 1'b0;
          end
        end
        LOAD: begin
          state_q <= SIZE;
          total_q <= sym_t'(code_q.nb) * sym_t'(code_q.z);
          info_q <= (sym_t'(code_q.nb) - sym_t'(code_q.mb)) * sym_t'(code_q.z);
          nb_q <= code_q.nb;
          parity_col_q <= COL_BITS'(code_q.nb - (COL_BITS + 1)'(code_q.mb));
          z_q <= sym_t'(code_q.z);
          z_last_q <= index_t'(code_q.z - 1'b1);
          m_q <= sym_t'(code_q.k0_sym[job_q.rv]);
          punct_rem_q <= sym_t'(code_q.punct);
          punct_col_q <= '0;
          first_col_q <= '0;
        end
        SIZE: begin
          state_q <= PLACE;
          last_sym_q <= total_q - sym_t'(code_q.punct) - sym_t'(code_q.shorten) - 1'b1;
          info_last_q <= info_q - sym_t'(code_q.punct) - sym_t'(code_q.shorten) - 1'b1;
        end
        PLACE: begin
          state_q <= WALK;
          first_rem_q <= m_q > info_last_q
              ? m_q + sym_t'(code_q.punct) + sym_t'(code_q.shorten) : m_q + sym_t'(code_q.punct);
        end
        WALK: begin
          if (first_more) begin
            first_rem_q <= first_rem_q - z_q;
            first_col_q <= first_col_q + 1'b1;
          end
          if (punct_more) begin
            punct_rem_q <= punct_rem_q - z_q;
            punct_col_q <= punct_col_q + 1'b1;
          end
          if (walk_done) begin
            state_q <= FETCH;
            col_q <= first_col_q;
            index_q <= index_t'(first_rem_q);
            left_q <= job_q.e_bits;
            beat_q <= '0;
          end
        end
        FETCH: begin
          if (take) begin
            stream_done_q <= rd_data.last;
            if (rd_data.err) begin
              failed_q <= 1'b1;
            end else begin
              beat_q <= beat_q + 1'b1;
            end
          end
          if (form) begin
            left_q <= left_q - 1'b1;
            m_q <= m_next;
            col_q <= col_next;
            index_q <= index_next;
            if (keep) begin
              out_valid_q <= 1'b1;
            end
          end
          if (stream_done_q && !out_valid_q) begin
            state_q <= DRAIN;
          end
        end
        // A write accepted a cycle ago may not show in cost_wr_idle yet, so the
        // response waits here for at least one more cycle.
        DRAIN: begin
          if (cost_wr_idle) begin
            state_q <= RESPOND;
          end
        end
        default: begin
          if (load_rsp_ready) begin
            state_q <= IDLE;
          end
        end
      endcase
    end
  end

  // DMA request
  always_comb begin
    rd_req = '0;
    rd_req.addr = job_q.in_addr;
    rd_req.len = DMA_LEN_BITS'(job_q.e_bits) << $clog2(SymbolBytes);
    rd_req.job = job_q.job;
  end

  assign rd_req_valid = req_valid_q;

  // context start, costs and response
  always_comb begin
    ctx_start = '0;
    ctx_start.valid = start_pending_q;
    ctx_start.ctx = job_q.ctx;
    ctx_start.costs = 1'b1;
  end

  assign cost_wr = out_q;
  assign cost_wr_valid = out_valid_q;

  always_comb begin
    load_rsp = '0;
    load_rsp.job = job_q.job;
    load_rsp.ctx = job_q.ctx;
    if (aborted_q) begin
      load_rsp.status = KL_ST_ABORTED;
    end else if (failed_q) begin
      load_rsp.status = KL_ST_READ_ERR;
    end else begin
      load_rsp.status = KL_ST_OK;
    end
  end

  assign load_rsp_valid = state_q == RESPOND;
  assign busy = state_q != IDLE || req_valid_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> !job.combine && job.e_bits != '0 && job.e_bits <= E_BITS'(MAX_COST_E))
  else $error("kl_ratematch_cost: cost load with COMBINE or E of %0d symbols", job.e_bits);

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req
  ))
  else $error("kl_ratematch_cost: DMA request changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n) take |-> rd_data.job == job_q.job)
  else $error("kl_ratematch_cost: cost beat of job %0d, expected %0d", rd_data.job, job_q.job);

  assert property (@(posedge clk) disable iff (!rst_n)
      take && !rd_data.err |-> left_q != '0 && rd_data.count == CountBits'(Bytes))
  else $error("kl_ratematch_cost: cost stream longer than E or with a short beat");

  assert property (@(posedge clk) disable iff (!rst_n)
      take && !rd_data.err && rd_data.last |-> form && left_q == E_BITS'(1))
  else $error("kl_ratematch_cost: cost stream ended %0d symbols early", left_q);

  assert property (@(posedge clk) disable iff (!rst_n) state_q == PLACE |-> m_q <= last_sym_q)
  else $error("kl_ratematch_cost: start symbol %0d past the buffer", m_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      cost_wr_valid && !cost_wr_ready |=> cost_wr_valid && $stable(
      cost_wr
  ))
  else $error("kl_ratematch_cost: cost write changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      cost_wr_valid |-> state_q == FETCH || state_q == DRAIN)
  else $error("kl_ratematch_cost: cost write while no cost load runs");

  assert property (@(posedge clk) disable iff (!rst_n)
      cost_wr_valid |-> (COL_BITS + 1)'(cost_wr.col) < nb_q
      && sym_t'({cost_wr.word, cost_wr.lane}) < z_q)
  else $error("kl_ratematch_cost: cost write to column %0d word %0d lane %0d is outside the code",
                cost_wr.col, cost_wr.word, cost_wr.lane);

  assert property (@(posedge clk) disable iff (!rst_n)
      cost_wr_valid |-> !start_pending_q)
  else $error("kl_ratematch_cost: cost write before its context start");

  assert property (@(posedge clk) disable iff (!rst_n)
      load_rsp_valid && !load_rsp_ready |=> load_rsp_valid && $stable(
      load_rsp
  ))
  else $error("kl_ratematch_cost: response changed before it was taken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
