// Parity computation of the encoder. We read the code's entries in order and
// turn each information entry (a column has two or three) into one
// multiply-accumulate per 16 positions, into an accumulator that sums every row
// so far with its weight w_i. At the end of each row the accumulator holds the
// prefix sum T_i, which is stored in that row's parity lines. The last prefix is
// D p_(mb-1), and every other parity follows from its own prefix as
// p_j = (T_j + b_0 p_(mb-1)) / (w_j a_j), so no parity waits on the one before it.
module kl_enc_core
  import kl_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned LineBits = LANES * GF_BITS,
    localparam int unsigned LineIndexBits = $clog2(MAX_N / LANES)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               start,
    input  logic           [    CODE_BITS-1:0] start_code,
    input  kl_code_table_t                     codes,
    output logic                               idle,
    output logic                               done,
    output kl_entry_req_t                      entry_req,
    output logic                               entry_req_valid,
    input  logic                               entry_req_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // the message halves of an entry are the decoder's
    input  kl_entry_rsp_t                      entry_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               entry_rsp_valid,
    output logic           [LineIndexBits-1:0] rd_line0,
    output logic           [LineIndexBits-1:0] rd_line1,
    input  logic           [     LineBits-1:0] rd_data0,
    input  logic           [     LineBits-1:0] rd_data1,
    output logic                               wr_en,
    output logic           [LineIndexBits-1:0] wr_line,
    output logic           [     LineBits-1:0] wr_data
);

  localparam int unsigned Order = GF_SIZE - 1;
  localparam int unsigned ChunkMax = MAX_Z / LANES;
  localparam int unsigned ChunkBits = $clog2(ChunkMax + 1);
  localparam int unsigned QBits = $clog2(ChunkMax);
  localparam int unsigned LaneBits = $clog2(LANES);
  localparam int unsigned RowSlots = 1 << ROW_BITS;
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned FifoBits = $clog2(FifoDepth);
  localparam int unsigned PipeDepth = 5;
  // Also covers the write register in front of kl_enc's buffers
  localparam int unsigned DrainCycles = PipeDepth + 1;
  localparam int unsigned DrainBits = $clog2(DrainCycles + 1);

  typedef logic [LineIndexBits-1:0] line_t;
  typedef logic [ChunkBits-1:0] chunk_t;
  typedef logic [QBits-1:0] q_t;
  typedef logic [ENTRY_BITS:0] entry_count_t;
  typedef kl_sym_t [LANES-1:0] line_syms_t;

  typedef enum logic [2:0] {
    CORE_IDLE,
    CORE_SETUP,
    CORE_RUN,
    CORE_DRAIN,
    CORE_PARITY,
    CORE_FINISH,
    CORE_DONE
  } core_state_e;

  typedef enum logic [1:0] {
    OP_NONE,
    OP_MAC,
    OP_STORE,
    OP_PARITY
  } op_e;

  typedef struct packed {
    line_t               line0;
    line_t               line1;
    logic [LaneBits-1:0] rot;
    q_t                  q;
    line_t               dest;
    kl_sym_t             alpha_log;
    kl_sym_t             beta_log;
    logic                beta_on;
  } command_t;

  function automatic kl_sym_t add_log(kl_sym_t a, kl_sym_t b);
    logic [GF_BITS:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum >= (GF_BITS + 1)'(Order) ? kl_sym_t'(sum - (GF_BITS + 1)'(Order)) : kl_sym_t'(sum);
  endfunction

  function automatic kl_sym_t neg_log(kl_sym_t a);
    return a == '0 ? '0 : kl_sym_t'(Order) - a;
  endfunction

  function automatic q_t wrap(logic [QBits:0] value, chunk_t chunks);
    return value >= (QBits + 1)'(chunks) ? q_t'(value - (QBits + 1)'(chunks)) : q_t'(value);
  endfunction

  core_state_e state_q;
  logic [DrainBits-1:0] drain_q;
  logic [CODE_BITS-1:0] code_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the rate-matching fields of the code are not needed here
  kl_code_t code;
  /* verilator lint_on UNUSEDSIGNAL */
  chunk_t chunks_q;
  logic [COL_BITS:0] first_parity_q;
  logic [ROW_BITS:0] rows_q;
  logic [MAX_MB-1:0][GF_BITS-1:0] weight_q;
  kl_sym_t closing_log;
  kl_sym_t closing_log_q;
  entry_count_t entries_q;
  line_t info_lines_q;
  line_t last_base_q;

  // entry stream
  entry_count_t req_index_q;
  entry_count_t popped_q;
  logic [FifoBits:0] in_flight_q;
  kl_entry_t fifo_q[FifoDepth];
  logic [FifoBits-1:0] fifo_wr_q;
  logic [FifoBits-1:0] fifo_rd_q;
  logic [FifoBits:0] fifo_count_q;
  logic req_fire;
  logic pop;
  logic take;
  kl_entry_t head;

  // head decode
  logic head_info;
  logic head_a;
  logic head_row_end;
  logic [COL_BITS:0] head_parity_index;
  kl_sym_t head_coef_log;
  kl_sym_t head_weight;
  kl_sym_t head_weight_log;
  kl_sym_t head_scaled_log;

  // current entry
  logic cur_valid_q;
  op_e cur_op_q;
  line_t cur_base_q;
  q_t cur_shift_hi_q;
  logic [LaneBits-1:0] cur_rot_q;
  kl_sym_t cur_coef_log_q;
  q_t q_q;
  logic cur_last;
  logic cur_free;
  line_t store_base_q;
  logic parity_seen_q;
  kl_sym_t [RowSlots-1:0] wa_log_q;
  kl_sym_t b0_log_q;
  kl_sym_t bd_log_q;

  // parity commands
  logic [ROW_BITS-1:0] row_q;
  logic last_row;
  line_t parity_base_q;
  kl_sym_t alpha_log;

  // pipeline
  op_e cmd_op_q;
  command_t cmd_q;
  op_e [PipeDepth-1:1] stage_op_q;
  command_t [PipeDepth-1:1] stage_q;
  logic [LineBits-1:0] data0_q;
  logic [LineBits-1:0] data1_q;
  line_syms_t x_q;
  line_syms_t y_q;
  line_syms_t x_log;
  line_syms_t y_log;
  logic [LANES-1:0] x_zero;
  logic [LANES-1:0] y_zero;
  line_syms_t x_log_q;
  line_syms_t y_log_q;
  logic [LANES-1:0] x_zero_q;
  logic [LANES-1:0] y_zero_q;
  line_syms_t x_product;
  line_syms_t y_product;
  line_syms_t x_product_q;
  line_syms_t y_product_q;
  line_syms_t [ChunkMax-1:0] acc_q;

  assign code = codes[code_q];
  assign idle = state_q == CORE_IDLE;
  assign done = state_q == CORE_DONE;
  assign last_row = row_q == ROW_BITS'(rows_q - 1'b1);
  assign cur_last = q_q == q_t'(chunks_q - 1'b1);
  assign cur_free = !cur_valid_q || cur_last;

  // sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CORE_IDLE;
      drain_q <= '0;
    end else begin
      unique case (state_q)
        CORE_IDLE: begin
          if (start) state_q <= CORE_SETUP;
        end
        CORE_SETUP: state_q <= CORE_RUN;
        CORE_RUN: begin
          if (popped_q == entries_q && !cur_valid_q) begin
            state_q <= CORE_DRAIN;
            drain_q <= DrainBits'(DrainCycles);
          end
        end
        CORE_DRAIN: begin
          drain_q <= drain_q - 1'b1;
          if (drain_q == '0) state_q <= CORE_PARITY;
        end
        CORE_PARITY: begin
          if (last_row && cur_last) begin
            state_q <= CORE_FINISH;
            drain_q <= DrainBits'(DrainCycles);
          end
        end
        CORE_FINISH: begin
          drain_q <= drain_q - 1'b1;
          if (drain_q == '0) state_q <= CORE_DONE;
        end
        default: state_q <= CORE_IDLE;
      endcase
    end
  end

  // Code dimensions, taken once per job
  /* verilator lint_off PINCONNECTEMPTY */  // coefficients, weights and D are never 0
  kl_gf_log u_closing_log (
      .sym (code.closing),
      .log (closing_log),
      .zero()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk) begin
    if (start && idle) begin
      code_q <= start_code;
    end
    if (state_q == CORE_SETUP) begin
      chunks_q       <= chunk_t'(code.z >> LaneBits);
      rows_q         <= code.mb;
      first_parity_q <= code.nb - (COL_BITS + 1)'(code.mb);
      weight_q       <= code.weight;
      closing_log_q  <= closing_log;
      entries_q      <= code.entries;
      info_lines_q   <= line_t'((code.nb - (COL_BITS + 1)'(code.mb)) * (code.z >> LaneBits));
      last_base_q    <= line_t'((code.nb - 1'b1) * (code.z >> LaneBits));
    end
  end

  // entry requests, limited by the room left in the response FIFO
  assign entry_req_valid = state_q == CORE_RUN && req_index_q != entries_q && in_flight_q != (FifoBits + 1)'(FifoDepth);
  assign entry_req.code = code_q;
  assign entry_req.index = ENTRY_BITS'(req_index_q);
  assign req_fire = entry_req_valid && entry_req_ready;
  assign head = fifo_q[fifo_rd_q];
  assign pop = state_q == CORE_RUN && fifo_count_q != '0 && cur_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_index_q  <= '0;
      popped_q     <= '0;
      in_flight_q  <= '0;
      fifo_wr_q    <= '0;
      fifo_rd_q    <= '0;
      fifo_count_q <= '0;
    end else begin
      if (state_q == CORE_SETUP) begin
        req_index_q <= '0;
        popped_q    <= '0;
      end else begin
        req_index_q <= req_index_q + entry_count_t'(req_fire);
        popped_q    <= popped_q + entry_count_t'(pop);
      end
      in_flight_q  <= in_flight_q + (FifoBits + 1)'(req_fire) - (FifoBits + 1)'(pop);
      fifo_count_q <= fifo_count_q + (FifoBits + 1)'(entry_rsp_valid) - (FifoBits + 1)'(pop);
      fifo_wr_q    <= fifo_wr_q + FifoBits'(entry_rsp_valid);
      fifo_rd_q    <= fifo_rd_q + FifoBits'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (entry_rsp_valid) fifo_q[fifo_wr_q] <= entry_rsp.entry;
  end

  // head decode
  /* verilator lint_off PINCONNECTEMPTY */  // coefficients, weights and D are never 0
  kl_gf_log u_coef_log (
      .sym (head.coef),
      .log (head_coef_log),
      .zero()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */  // coefficients, weights and D are never 0
  kl_gf_log u_weight_log (
      .sym (head_weight),
      .log (head_weight_log),
      .zero()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign head_weight = head.row < ROW_BITS'(MAX_MB) ? weight_q[head.row] : '0;
  assign head_scaled_log = add_log(head_coef_log, head_weight_log);
  assign head_info = (COL_BITS + 1)'(head.col) < first_parity_q;
  assign head_parity_index = (COL_BITS + 1)'(head.col) - first_parity_q;
  assign head_a = head_parity_index == (COL_BITS + 1)'(head.row);
  assign head_row_end = !head_info && parity_seen_q;
  assign take = pop && (head_info || head_row_end);

  // Each row ends with its two parity entries, which give a_j and b_j
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q   <= 1'b0;
      q_q           <= '0;
      parity_seen_q <= 1'b0;
      row_q         <= '0;
    end else begin
      if (state_q == CORE_SETUP) begin
        cur_valid_q   <= 1'b0;
        q_q           <= '0;
        parity_seen_q <= 1'b0;
      end else if (state_q == CORE_RUN) begin
        if (cur_valid_q) q_q <= cur_last ? '0 : q_q + 1'b1;
        if (cur_free) cur_valid_q <= take;
        if (pop && !head_info) parity_seen_q <= !parity_seen_q;
      end else if (state_q == CORE_DRAIN) begin
        q_q   <= '0;
        row_q <= '0;
      end else if (state_q == CORE_PARITY) begin
        q_q <= cur_last ? '0 : q_q + 1'b1;
        if (cur_last) row_q <= row_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      cur_op_q       <= head_info ? OP_MAC : OP_STORE;
      cur_base_q     <= line_t'(head.col * chunks_q);
      cur_shift_hi_q <= q_t'(head.shift >> LaneBits);
      cur_rot_q      <= head.shift[LaneBits-1:0];
      cur_coef_log_q <= head_scaled_log;
    end
    if (pop && !head_info) begin
      if (head_a) begin
        wa_log_q[head.row] <= head_scaled_log;
      end else if (head.row == '0) begin
        b0_log_q <= head_coef_log;
      end
    end
    if (state_q == CORE_SETUP) begin
      store_base_q <= line_t'((code.nb - (COL_BITS + 1)'(code.mb)) * (code.z >> LaneBits));
    end else if (state_q == CORE_RUN && cur_valid_q && cur_last && cur_op_q == OP_STORE) begin
      store_base_q <= store_base_q + line_t'(chunks_q);
    end
    if (state_q == CORE_DRAIN) begin
      bd_log_q      <= add_log(b0_log_q, neg_log(closing_log_q));
      parity_base_q <= info_lines_q;
    end else if (state_q == CORE_PARITY && cur_last) begin
      parity_base_q <= parity_base_q + line_t'(chunks_q);
    end
  end

  // commands
  assign alpha_log = last_row || row_q >= ROW_BITS'(MAX_MB) ? neg_log(
      closing_log_q
  ) : neg_log(
      wa_log_q[row_q]
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_op_q <= OP_NONE;
    end else if (state_q == CORE_RUN && cur_valid_q) begin
      cmd_op_q <= cur_op_q;
    end else if (state_q == CORE_PARITY) begin
      cmd_op_q <= OP_PARITY;
    end else begin
      cmd_op_q <= OP_NONE;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == CORE_PARITY) begin
      cmd_q.line0     <= parity_base_q + line_t'(q_q);
      cmd_q.line1     <= last_base_q + line_t'(q_q);
      cmd_q.rot       <= '0;
      cmd_q.q         <= q_q;
      cmd_q.dest      <= parity_base_q + line_t'(q_q);
      cmd_q.alpha_log <= alpha_log;
      cmd_q.beta_log  <= add_log(bd_log_q, alpha_log);
      cmd_q.beta_on   <= !last_row;
    end else begin
      cmd_q.line0 <= cur_base_q + line_t'(wrap(
          (QBits + 1)'(q_q) + (QBits + 1)'(cur_shift_hi_q), chunks_q
      ));
      cmd_q.line1 <= cur_base_q + line_t'(wrap(
          (QBits + 1)'(q_q) + (QBits + 1)'(cur_shift_hi_q) + 1'b1, chunks_q
      ));
      cmd_q.rot <= cur_rot_q;
      cmd_q.q <= q_q;
      cmd_q.dest <= store_base_q + line_t'(q_q);
      cmd_q.alpha_log <= cur_coef_log_q;
      cmd_q.beta_log <= '0;
      cmd_q.beta_on <= 1'b0;
    end
  end

  // line read
  assign rd_line0 = cmd_q.line0;
  assign rd_line1 = cmd_q.line1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_op_q <= {(PipeDepth - 1) {OP_NONE}};
    end else begin
      stage_op_q <= {stage_op_q[PipeDepth-2:1], cmd_op_q};
    end
  end

  always_ff @(posedge clk) begin
    stage_q <= {stage_q[PipeDepth-2:1], cmd_q};
    data0_q <= rd_data0;
    data1_q <= rd_data1;
  end

  // rotate to the lanes
  always_ff @(posedge clk) begin
    kl_sym_t [2*LANES-1:0] both;
    both = {data1_q, data0_q};
    for (int lane = 0; lane < LANES; lane++) begin
      x_q[lane] <= both[lane+int'(stage_q[1].rot)];
    end
    y_q <= data1_q;
  end

  // multiply by log tables
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    kl_gf_log u_x_log (
        .sym (x_q[lane]),
        .log (x_log[lane]),
        .zero(x_zero[lane])
    );

    kl_gf_log u_y_log (
        .sym (y_q[lane]),
        .log (y_log[lane]),
        .zero(y_zero[lane])
    );

    kl_gf_exp u_x_exp (
        .power({1'b0, x_log_q[lane]} + {1'b0, stage_q[3].alpha_log}),
        .sym  (x_product[lane])
    );

    kl_gf_exp u_y_exp (
        .power({1'b0, y_log_q[lane]} + {1'b0, stage_q[3].beta_log}),
        .sym  (y_product[lane])
    );
  end

  always_ff @(posedge clk) begin
    x_log_q  <= x_log;
    y_log_q  <= y_log;
    x_zero_q <= x_zero;
    y_zero_q <= y_zero;
    for (int lane = 0; lane < LANES; lane++) begin
      x_product_q[lane] <= x_zero_q[lane] ? '0 : x_product[lane];
      y_product_q[lane] <= y_zero_q[lane] || !stage_q[3].beta_on ? '0 : y_product[lane];
    end
  end

  // accumulate and write back
  always_ff @(posedge clk) begin
    if (state_q == CORE_SETUP) begin
      acc_q <= '0;
    end else if (stage_op_q[4] == OP_MAC) begin
      acc_q[stage_q[4].q] <= acc_q[stage_q[4].q] ^ x_product_q;
    end
  end

  assign wr_en   = stage_op_q[4] == OP_STORE || stage_op_q[4] == OP_PARITY;
  assign wr_line = stage_q[4].dest;
  assign wr_data = stage_op_q[4] == OP_STORE ? acc_q[stage_q[4].q] : x_product_q ^ y_product_q;

`ifndef SYNTHESIS
  kl_code_t locked_code;

  // INVALIDATE changes only valid and k0_aligned, which reads 0 on an invalid code
  always_comb begin
    locked_code = code;
    locked_code.valid = 1'b0;
    locked_code.k0_aligned = '0;
  end

  function automatic logic legal_dimensions(int z, int nb, int mb, kl_sym_t closing);
    return z > 0 && z <= int'(MAX_Z) && z % int'(LANES) == 0 && mb > 0 && mb <= int'(MAX_MB) &&
        mb < nb && nb <= int'(MAX_NB) && closing != '0;
  endfunction

  function automatic entry_count_t row_weight_sum(logic [MAX_MB-1:0][RW_BITS-1:0] row_weight,
                                                  logic [ROW_BITS:0] rows);
    entry_count_t sum = '0;
    for (int row = 0; row < MAX_MB; row++) begin
      if (row < int'(rows)) sum += entry_count_t'(row_weight[row]);
    end
    return sum;
  endfunction

  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n) entry_rsp_valid |-> in_flight_q > fifo_count_q)
  else $error("kl_enc_core: entry response without a request");

  assert property (@(posedge clk) disable iff (!rst_n) fifo_count_q <= (FifoBits + 1)'(FifoDepth))
  else $error("kl_enc_core: entry FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) entry_req_valid && !entry_req_ready |=> entry_req_valid && $stable(
      entry_req
  ))
  else $error("kl_enc_core: entry request changed before it was taken");

  // INVALIDATE clears the valid bit under a job that runs on to the end, so we check the
  // fields that stay locked while the code is BUSY instead.
  assert property (@(posedge clk) disable iff (!rst_n) state_q == CORE_SETUP |-> legal_dimensions(
      int'(code.z), int'(code.nb), int'(code.mb), code.closing
  ))
  else $error("kl_enc_core: job on a code with illegal dimensions");

  assert property (@(posedge clk) disable iff (!rst_n) !idle && state_q != CORE_SETUP |-> $stable(
      locked_code
  ))
  else $error("kl_enc_core: code %0d changed under a running job", code_q);

  assert property (@(posedge clk) disable iff (!rst_n) state_q == CORE_SETUP |-> code.entries == row_weight_sum(
      code.row_weight, code.mb
  ))
  else $error("kl_enc_core: the entry count is not the sum of the row weights");

  assert property (@(posedge clk) disable iff (!rst_n) pop && head_info |-> $bits(
      code.z
  )'(head.shift) < code.z)
  else $error("kl_enc_core: shift out of range");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
