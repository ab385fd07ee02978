// Commit check of one code-table entry. We first check the dimensions and the rate-matching
// sizes, then walk the code's base entries one per cycle as the entry RAM returns them,
// noting the block rows of every column, and step through the parity rows to get the encoder
// weights w_i and the closing value D in the log domain. A second walk reads every entry again
// and writes it back with its message half and the rows of its column's other entries. The
// result is the lowest-numbered refuse reason, or 0 with the derived fields of the code. Beside
// the walk we divide every k0 by 6, which tells the symbol-cost jobs which RVs start on a symbol.
module kl_regs_commit
  import kl_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    localparam int unsigned ZBits = $clog2(MAX_Z + 1),
    localparam int unsigned NbBits = COL_BITS + 1,
    localparam int unsigned MbBits = ROW_BITS + 1,
    localparam int unsigned K0Bits = BUF_BITS,
    localparam int unsigned LenBits = BUF_BITS + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                                start,
    input logic [       ZBits-1:0]             z,
    input logic [      NbBits-1:0]             nb,
    input logic [      MbBits-1:0]             mb,
    input logic [  ENTRY_BITS-1:0]             count,
    input kl_cnp_kind_t                        cnp_kind,
    input logic [SYM_IDX_BITS-1:0]             punct,
    input logic [SYM_IDX_BITS-1:0]             shorten,
    input logic [             3:0][K0Bits-1:0] k0,

    output logic                       rd_req_valid,
    input  logic                       rd_req_ready,
    output logic      [ENTRY_BITS-1:0] rd_req_index,
    input  logic                       rd_rsp_valid,
    input  kl_entry_t                  rd_rsp_entry,

    output logic                           link_wr_next,
    output logic                           link_wr_valid,
    output logic          [ENTRY_BITS-1:0] link_wr_index,
    output kl_entry_rsp_t                  link_wr_data,

    output logic                                     busy,
    output logic                                     done,
    output logic    [         3:0]                   reason,
    output logic    [ENTRY_BITS:0]                   entries,
    output logic    [  MAX_MB-1:0][     RW_BITS-1:0] row_weight,
    output logic    [  MAX_MB-1:0][     GF_BITS-1:0] weight,
    output kl_sym_t                                  closing,
    output logic    [ LenBits-1:0]                   buf_len,
    output logic    [         3:0]                   k0_aligned,
    output logic    [         3:0][SYM_IDX_BITS-1:0] k0_sym
);

  localparam int unsigned Order = GF_SIZE - 1;
  localparam int unsigned BlockBits = 8;
  localparam int unsigned RunBits = ENTRY_BITS + 1;
  localparam int unsigned MinRowWeight = Cfg.min_row_weight;
  localparam int unsigned RowSlots = 1 << ROW_BITS;
  localparam int unsigned ColSlots = 1 << COL_BITS;
  localparam int unsigned CountBits = $clog2(MAX_COL_WEIGHT + 2);
  localparam logic [CountBits-1:0] CountOver = CountBits'(MAX_COL_WEIGHT + 1);
  localparam int unsigned DivStepBits = $clog2(K0Bits + 1);
  localparam logic [3:0] Six = 4'd6;

  localparam logic [3:0] ReasonOk = 4'd0;
  localparam logic [3:0] ReasonDimensions = 4'd1;
  localparam logic [3:0] ReasonOrder = 4'd2;
  localparam logic [3:0] ReasonSameRow = 4'd3;
  localparam logic [3:0] ReasonColumnWeight = 4'd4;
  localparam logic [3:0] ReasonRowWeight = 4'd5;
  localparam logic [3:0] ReasonEntry = 4'd6;
  localparam logic [3:0] ReasonParity = 4'd7;
  localparam logic [3:0] ReasonSingular = 4'd8;
  localparam logic [3:0] ReasonRateMatch = 4'd9;
  localparam logic [3:0] ReasonCheckNode = 4'd11;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SIZES,
    ST_LENGTH,
    ST_WALK,
    ST_CLOSE,
    ST_WEIGHTS,
    ST_LINK,
    ST_DONE
  } state_e;

  state_e state_q;

  logic [ZBits-1:0] z_q;
  logic [NbBits-1:0] nb_q;
  logic [MbBits-1:0] mb_q;
  logic [ENTRY_BITS-1:0] count_q;
  kl_cnp_kind_t cnp_kind_q;
  logic [SYM_IDX_BITS-1:0] punct_q;
  logic [SYM_IDX_BITS-1:0] shorten_q;
  logic [3:0][K0Bits-1:0] k0_q;

  logic [2:0] z_blocks;
  logic z_legal;
  logic [NbBits-1:0] info_cols;
  logic [BlockBits-1:0] n_blocks;
  logic [BlockBits-1:0] k_blocks;
  logic [BlockBits-1:0] info3;
  logic [BlockBits-1:0] info6;
  logic [BlockBits-1:0] nb5;
  logic count_bad;
  logic dims_bad;
  logic dims_bad_q;

  logic [NbBits-1:0] info_cols_q;
  logic [SYM_IDX_BITS:0] n_syms_q;
  logic [BlockBits+3:0] k_syms_q;
  logic [SYM_IDX_BITS:0] punct_shorten_q;
  logic [SYM_IDX_BITS:0] sent_syms;
  logic [LenBits-1:0] len_q;
  logic rate_bad_q;

  logic [ENTRY_BITS:0] entries_q;
  logic [ENTRY_BITS:0] req_count_q;
  logic [ENTRY_BITS:0] rsp_count_q;
  logic last_rsp;

  logic fail_order_q;
  logic fail_same_q;
  logic fail_column_q;
  logic fail_row_q;
  logic fail_entry_q;
  logic fail_parity_q;
  logic fail_singular_q;
  logic fail_check_q;

  logic [ROW_BITS-1:0] prev_row_q;
  logic [COL_BITS-1:0] prev_col_q;
  logic [RunBits-1:0] run_q;
  logic [ColSlots-1:0][CountBits-1:0] col_count_q;
  logic [ColSlots-1:0][MAX_COL_WEIGHT-1:0][ROW_BITS-1:0] col_rows_q;
  logic [CountBits-1:0] entry_rank;
  logic [MAX_MB-1:0][RW_BITS-1:0] row_weight_q;
  logic [RowSlots-1:0][GF_BITS-1:0] log_a_q;
  logic [RowSlots-1:0][GF_BITS-1:0] log_b_q;
  logic [MAX_MB-1:0][GF_BITS-1:0] weight_q;
  kl_sym_t closing_q;

  kl_entry_t entry;
  kl_entry_t entry_q;
  logic rsp_valid_q;
  logic first_rsp;
  logic key_less;
  logic key_equal;
  logic row_out;
  logic col_out;
  logic is_parity;
  logic [COL_BITS-1:0] parity_col;
  logic [ROW_BITS-1:0] wrap_row;
  logic parity_bad;
  logic run_legal;
  logic run_ems;
  kl_sym_t log_coef;
  logic coef_zero;

  logic [ROW_BITS-1:0] step_q;
  logic [GF_BITS-1:0] log_w_q;
  logic [GF_BITS:0] with_a;
  logic [GF_BITS-1:0] with_a_mod;
  logic [GF_BITS:0] next_log_w;
  logic [GF_BITS-1:0] next_log_w_mod;
  logic [GF_BITS-1:0] step_log_a;
  logic [GF_BITS-1:0] step_log_b;
  logic [GF_BITS-1:0] step_log_a_q;
  logic [GF_BITS-1:0] step_log_b_q;
  logic last_step_q;
  logic weight_add_q;
  kl_sym_t w_sym;
  kl_sym_t aw_sym;
  kl_sym_t b0_sym;
  logic last_step;
  logic info_bad;
  logic parity_weight_bad;
  logic fail_parity_weight_q;

  // k0 div 6
  logic [DivStepBits-1:0] div_step_q;
  logic div_run;
  logic [3:0][K0Bits-1:0] div_bits_q;
  logic [3:0][2:0] div_rem_q;

  // link walk
  logic link_rsp;
  logic link_last_wr;
  logic [ENTRY_BITS:0] wr_count_q;
  logic stage_valid_q;
  logic [ENTRY_BITS-1:0] stage_index_q;
  kl_entry_t stage_entry_q;
  logic stage_three_q;
  logic [MAX_COL_WEIGHT-1:0][ROW_BITS-1:0] stage_rows_q;
  kl_entry_link_t stage_link;
  logic link_valid_q;
  logic [ENTRY_BITS-1:0] link_index_q;
  kl_entry_rsp_t link_data_q;

  // dimension checks, Z/16 times nb stands in for N/16
  assign z_blocks = z_q[ZBits-1:4];
  assign z_legal = z_q[3:0] == '0 && z_blocks != '0 && z_blocks <= 3'd4;
  assign info_cols = nb_q - NbBits'(mb_q);
  assign n_blocks = (z_blocks[0] ? BlockBits'(nb_q) : '0) +
      (z_blocks[1] ? BlockBits'(nb_q) << 1 : '0) +
      (z_blocks[2] ? BlockBits'(nb_q) << 2 : '0);
  assign k_blocks = (z_blocks[0] ? BlockBits'(info_cols) : '0) +
      (z_blocks[1] ? BlockBits'(info_cols) << 1 : '0) +
      (z_blocks[2] ? BlockBits'(info_cols) << 2 : '0);
  assign info3 = (BlockBits'(info_cols) << 1) + BlockBits'(info_cols);
  assign info6 = info3 << 1;
  assign nb5 = (BlockBits'(nb_q) << 2) + BlockBits'(nb_q);
  assign count_bad = count_q > ENTRY_BITS'(MAX_ENTRIES);
  assign dims_bad = !z_legal || mb_q < MbBits'(2) || NbBits'(mb_q) >= nb_q ||
      nb_q > NbBits'(MAX_NB) || mb_q > MbBits'(MAX_MB) || n_blocks > BlockBits'(MAX_N / 16) ||
      info3 < BlockBits'(nb_q) || info6 > nb5 || count_bad;

  // buffer length L = 6 (N - P - S)
  assign sent_syms = n_syms_q - punct_shorten_q;

  // entry walk, one cycle behind the RAM so its read path ends in a register
  assign entry = entry_q;
  assign first_rsp = rsp_count_q == '0;
  assign last_rsp = rsp_count_q == entries_q - (ENTRY_BITS + 1)'(1);
  assign key_less = {entry.row, entry.col} < {prev_row_q, prev_col_q};
  assign key_equal = {entry.row, entry.col} == {prev_row_q, prev_col_q};
  assign row_out = MbBits'(entry.row) >= mb_q;
  assign col_out = NbBits'(entry.col) >= nb_q;
  assign is_parity = NbBits'(entry.col) >= info_cols_q && !col_out;
  assign parity_col = entry.col - COL_BITS'(info_cols_q);
  assign wrap_row = MbBits'(parity_col) == mb_q - MbBits'(1) ? '0 : ROW_BITS'(parity_col + 1'b1);
  assign parity_bad = entry.shift != '0 ||
      (entry.row != ROW_BITS'(parity_col) && entry.row != wrap_row);
  assign run_legal = run_q >= RunBits'(MinRowWeight) && run_q <= RunBits'(MAX_RW);
  assign run_ems = run_q <= RunBits'(EMS_MAX_RW);
  assign entry_rank = col_count_q[entry.col];

  kl_gf_log #(
      .Cfg(Cfg)
  ) u_coef_log (
      .sym (entry.coef),
      .log (log_coef),
      .zero(coef_zero)
  );

  // information columns take 2 or 3 entries, parity columns exactly 2
  always_comb begin
    info_bad = 1'b0;
    parity_weight_bad = 1'b0;
    for (int unsigned col = 0; col < MAX_NB; col++) begin
      if (col < info_cols_q) begin
        if (col_count_q[col] < CountBits'(2) || col_count_q[col] > CountBits'(MAX_COL_WEIGHT)) begin
          info_bad = 1'b1;
        end
      end else if (col < nb_q && col_count_q[col] != CountBits'(2)) begin
        parity_weight_bad = 1'b1;
      end
    end
  end

  // Weight steps, w_(j+1) = w_j a_j / b_(j+1) and D = w_(mb-1) a_(mb-1) + b_0. Each step
  // takes two cycles: the first registers the step's coefficient logs and the second adds them,
  // because the row select and the two modular adds missed the clock as one cycle.
  assign step_log_a = log_a_q[step_q];
  assign step_log_b = last_step ? '0 : log_b_q[step_q+1'b1];
  assign last_step = MbBits'(step_q) == mb_q - MbBits'(1);
  assign with_a = log_w_q + step_log_a_q;
  assign with_a_mod = with_a >= (GF_BITS + 1)'(Order) ? GF_BITS'(with_a - Order) :
      with_a[GF_BITS-1:0];
  assign next_log_w = with_a_mod + GF_BITS'(Order - step_log_b_q);
  assign next_log_w_mod = next_log_w >= (GF_BITS + 1)'(Order) ? GF_BITS'(next_log_w - Order) :
      next_log_w[GF_BITS-1:0];

  kl_gf_exp #(
      .Cfg(Cfg)
  ) u_w_exp (
      .power({1'b0, log_w_q}),
      .sym  (w_sym)
  );

  kl_gf_exp #(
      .Cfg(Cfg)
  ) u_aw_exp (
      .power({1'b0, with_a_mod}),
      .sym  (aw_sym)
  );

  kl_gf_exp #(
      .Cfg(Cfg)
  ) u_b0_exp (
      .power({1'b0, log_b_q[0]}),
      .sym  (b0_sym)
  );

  // sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      req_count_q <= '0;
      rsp_count_q <= '0;
      step_q <= '0;
      weight_add_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      wr_count_q <= '0;
      done <= 1'b0;
    end else begin
      rsp_valid_q <= rd_rsp_valid;
      done <= 1'b0;
      unique case (state_q)
        ST_IDLE: begin
          if (start) begin
            state_q <= ST_SIZES;
          end
        end
        ST_SIZES: begin
          if (dims_bad) begin
            state_q <= ST_DONE;
          end else begin
            state_q <= ST_LENGTH;
          end
          req_count_q <= '0;
          rsp_count_q <= '0;
        end
        ST_LENGTH: state_q <= ST_WALK;
        ST_WALK: begin
          if (rd_req_valid && rd_req_ready) begin
            req_count_q <= req_count_q + 1'b1;
          end
          if (rsp_valid_q) begin
            rsp_count_q <= rsp_count_q + 1'b1;
            if (last_rsp) begin
              state_q <= ST_CLOSE;
            end
          end
        end
        ST_CLOSE: begin
          step_q <= '0;
          weight_add_q <= 1'b0;
          state_q <= ST_WEIGHTS;
        end
        ST_WEIGHTS: begin
          weight_add_q <= !weight_add_q;
          if (weight_add_q) begin
            step_q <= step_q + 1'b1;
            if (last_step_q) begin
              state_q <= ST_LINK;
            end
          end
          req_count_q <= '0;
          rsp_count_q <= '0;
          wr_count_q  <= '0;
        end
        ST_LINK: begin
          if (rd_req_valid && rd_req_ready) begin
            req_count_q <= req_count_q + 1'b1;
          end
          if (rsp_valid_q) begin
            rsp_count_q <= rsp_count_q + 1'b1;
          end
          if (link_valid_q) begin
            wr_count_q <= wr_count_q + 1'b1;
            if (link_last_wr) begin
              state_q <= ST_DONE;
            end
          end
        end
        ST_DONE: begin
          done <= 1'b1;
          state_q <= ST_IDLE;
        end
        default:   state_q <= ST_IDLE;
      endcase
    end
  end

  assign busy = state_q != ST_IDLE || done;
  assign rd_req_valid = (state_q == ST_WALK || state_q == ST_LINK) && req_count_q < entries_q;
  assign rd_req_index = ENTRY_BITS'(req_count_q);

  // datapath
  always_ff @(posedge clk) begin
    if (rd_rsp_valid) begin
      entry_q <= rd_rsp_entry;
    end

    if (state_q == ST_IDLE && start) begin
      z_q <= z;
      nb_q <= nb;
      mb_q <= mb;
      count_q <= count;
      cnp_kind_q <= cnp_kind;
      punct_q <= punct;
      shorten_q <= shorten;
      k0_q <= k0;
    end

    if (state_q == ST_SIZES) begin
      info_cols_q <= info_cols;
      dims_bad_q <= dims_bad;
      entries_q <= count_q == '0 ? (ENTRY_BITS + 1)'({nb_q, 1'b0}) : (ENTRY_BITS + 1)'(count_q);
      n_syms_q <= {n_blocks[SYM_IDX_BITS-4:0], 4'b0};
      k_syms_q <= {k_blocks, 4'b0};
      punct_shorten_q <= (SYM_IDX_BITS + 1)'(punct_q) + (SYM_IDX_BITS + 1)'(shorten_q);
      fail_order_q <= 1'b0;
      fail_same_q <= 1'b0;
      fail_row_q <= 1'b0;
      fail_entry_q <= 1'b0;
      fail_parity_q <= 1'b0;
      fail_singular_q <= 1'b0;
      fail_check_q <= 1'b0;
      run_q <= '0;
      col_count_q <= '0;
      col_rows_q <= '0;
      row_weight_q <= '0;
      weight_q <= '0;
      log_a_q <= '0;
      log_b_q <= '0;
      log_w_q <= '0;
    end

    if (state_q == ST_LENGTH) begin
      len_q <= LenBits'({sent_syms, 2'b0}) + LenBits'({sent_syms, 1'b0});
      rate_bad_q <= (BlockBits + 4)'(punct_shorten_q) >= k_syms_q;
    end

    if (state_q == ST_WALK && rsp_valid_q) begin
      prev_row_q <= entry.row;
      prev_col_q <= entry.col;
      if (row_out || col_out || (!first_rsp && key_less)) begin
        fail_order_q <= 1'b1;
      end
      if (!first_rsp && key_equal) begin
        fail_same_q <= 1'b1;
      end
      // block rows of each column in walk order, which is row order once ORDER holds
      if (!col_out && entry_rank != CountOver) begin
        col_count_q[entry.col] <= entry_rank + 1'b1;
        if (entry_rank < CountBits'(MAX_COL_WEIGHT)) begin
          col_rows_q[entry.col][entry_rank] <= entry.row;
        end
      end

      // row weights from run lengths, a skipped row has weight 0
      if (first_rsp) begin
        run_q <= RunBits'(1);
        if (entry.row != '0) begin
          fail_row_q <= 1'b1;
        end
      end else if (entry.row == prev_row_q) begin
        run_q <= run_q + 1'b1;
      end else begin
        run_q <= RunBits'(1);
        if (!run_legal || entry.row != prev_row_q + 1'b1) begin
          fail_row_q <= 1'b1;
        end
        if (!run_ems && cnp_kind_q == KL_CNP_EMS) begin
          fail_check_q <= 1'b1;
        end
        if (prev_row_q < ROW_BITS'(MAX_MB)) begin
          row_weight_q[prev_row_q] <= RW_BITS'(run_q);
        end
      end

      if (coef_zero || ZBits'(entry.shift) >= z_q) begin
        fail_entry_q <= 1'b1;
      end

      // parity part, a_j in row j and b in the row below or row 0
      if (is_parity) begin
        if (parity_bad) begin
          fail_parity_q <= 1'b1;
        end else if (entry.row == ROW_BITS'(parity_col)) begin
          log_a_q[parity_col] <= log_coef;
        end else begin
          log_b_q[entry.row] <= log_coef;
        end
      end
    end

    if (state_q == ST_CLOSE) begin
      if (!run_legal || MbBits'(prev_row_q) != mb_q - MbBits'(1)) begin
        fail_row_q <= 1'b1;
      end
      if (!run_ems && cnp_kind_q == KL_CNP_EMS) begin
        fail_check_q <= 1'b1;
      end
      if (prev_row_q < ROW_BITS'(MAX_MB)) begin
        row_weight_q[prev_row_q] <= RW_BITS'(run_q);
      end
      rate_bad_q <= rate_bad_q || LenBits'(k0_q[0]) >= len_q || LenBits'(k0_q[1]) >= len_q ||
          LenBits'(k0_q[2]) >= len_q || LenBits'(k0_q[3]) >= len_q;
    end

    if (state_q == ST_WEIGHTS) begin
      if (!weight_add_q) begin
        step_log_a_q <= step_log_a;
        step_log_b_q <= step_log_b;
        last_step_q  <= last_step;
      end else begin
        weight_q[step_q] <= w_sym;
        log_w_q <= next_log_w_mod;
        if (last_step_q) begin
          closing_q <= aw_sym ^ b0_sym;
          fail_singular_q <= (aw_sym ^ b0_sym) == '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_column_q <= 1'b0;
      fail_parity_weight_q <= 1'b0;
    end else if (state_q == ST_SIZES) begin
      fail_column_q <= 1'b0;
      fail_parity_weight_q <= 1'b0;
    end else if (state_q == ST_CLOSE) begin
      fail_column_q <= info_bad;
      fail_parity_weight_q <= parity_weight_bad;
    end
  end

  // RV alignment
  // We divide each k0 by 6 one quotient bit a cycle, MSB first, while the walk runs. The
  // dividend shifts out of div_bits_q as the quotient shifts in, and the remainder stays below 6.
  assign div_run = div_step_q != DivStepBits'(K0Bits);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_step_q <= DivStepBits'(K0Bits);
    end else if (state_q == ST_SIZES) begin
      div_step_q <= '0;
    end else if (div_run) begin
      div_step_q <= div_step_q + 1'b1;
    end
  end

  for (genvar rv = 0; rv < 4; rv++) begin : g_div
    logic [3:0] partial;
    logic quotient_bit;

    assign partial = {div_rem_q[rv], div_bits_q[rv][K0Bits-1]};
    assign quotient_bit = partial >= Six;

    always_ff @(posedge clk) begin
      if (state_q == ST_SIZES) begin
        div_bits_q[rv] <= k0_q[rv];
        div_rem_q[rv]  <= '0;
      end else if (div_run) begin
        div_bits_q[rv] <= {div_bits_q[rv][K0Bits-2:0], quotient_bit};
        div_rem_q[rv]  <= quotient_bit ? 3'(partial - Six) : partial[2:0];
      end
    end

    assign k0_aligned[rv] = div_rem_q[rv] == '0;
    assign k0_sym[rv] = div_bits_q[rv][SYM_IDX_BITS-1:0];
  end

  // Link walk, two stages after the entry register: the first fetches the rows of the entry's
  // column, the second ranks the entry among them and picks the other rows.
  assign link_rsp = state_q == ST_LINK && rsp_valid_q;
  assign link_last_wr = wr_count_q == entries_q - (ENTRY_BITS + 1)'(1);

  always_comb begin
    stage_link.three = stage_three_q;
    if (stage_entry_q.row == stage_rows_q[0]) begin
      stage_link.half = KL_HALF_A;
      stage_link.other_lo = stage_rows_q[1];
      stage_link.other_hi = stage_three_q ? stage_rows_q[2] : stage_rows_q[1];
    end else if (stage_entry_q.row == stage_rows_q[1]) begin
      stage_link.half = KL_HALF_B;
      stage_link.other_lo = stage_rows_q[0];
      stage_link.other_hi = stage_three_q ? stage_rows_q[2] : stage_rows_q[0];
    end else begin
      stage_link.half = KL_HALF_C;
      stage_link.other_lo = stage_rows_q[0];
      stage_link.other_hi = stage_rows_q[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      link_valid_q  <= 1'b0;
    end else begin
      stage_valid_q <= link_rsp;
      link_valid_q  <= stage_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (link_rsp) begin
      stage_index_q <= ENTRY_BITS'(rsp_count_q);
      stage_entry_q <= entry;
      stage_rows_q  <= col_rows_q[entry.col];
      stage_three_q <= col_count_q[entry.col] == CountBits'(MAX_COL_WEIGHT);
    end
    if (stage_valid_q) begin
      link_index_q <= stage_index_q;
      link_data_q  <= '{entry: stage_entry_q, link: stage_link};
    end
  end

  assign link_wr_next  = stage_valid_q;
  assign link_wr_valid = link_valid_q;
  assign link_wr_index = link_index_q;
  assign link_wr_data  = link_data_q;

  // first failing reason in table order
  always_comb begin
    if (dims_bad_q) reason = ReasonDimensions;
    else if (fail_order_q) reason = ReasonOrder;
    else if (fail_same_q) reason = ReasonSameRow;
    else if (fail_column_q) reason = ReasonColumnWeight;
    else if (fail_row_q) reason = ReasonRowWeight;
    else if (fail_entry_q) reason = ReasonEntry;
    else if (fail_parity_q || fail_parity_weight_q) reason = ReasonParity;
    else if (fail_singular_q) reason = ReasonSingular;
    else if (rate_bad_q) reason = ReasonRateMatch;
    else if (fail_check_q) reason = ReasonCheckNode;
    else reason = ReasonOk;
  end

  assign row_weight = row_weight_q;
  assign weight = weight_q;
  assign closing = closing_q;
  assign buf_len = len_q;
  assign entries = entries_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_rsp_valid |-> (state_q == ST_WALK || state_q == ST_LINK) && rsp_count_q < req_count_q)
  else $error("kl_regs_commit: entry response without a request");

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req_index
  ))
  else $error("kl_regs_commit: entry request dropped before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) start |-> state_q == ST_IDLE)
  else $error("kl_regs_commit: start while a commit runs");

  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_WEIGHTS |-> MbBits'(step_q) < mb_q)
  else $error("kl_regs_commit: weight step past the last parity row");

  assert property (@(posedge clk) disable iff (!rst_n) done && reason == ReasonOk |-> !div_run)
  else $error("kl_regs_commit: code accepted before its k0 division ended");

  assert property (@(posedge clk) disable iff (!rst_n)
      link_wr_valid |-> state_q == ST_LINK && wr_count_q < entries_q)
  else $error("kl_regs_commit: link write outside the link walk");

  assert property (@(posedge clk) disable iff (!rst_n) link_wr_next |=> link_wr_valid)
  else $error("kl_regs_commit: link write not where it was announced");

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid |-> entries_q <= (ENTRY_BITS + 1)'(MAX_ENTRIES))
  else $error("kl_regs_commit: walk past the entry table");

  for (genvar row = 0; row < MAX_MB; row++) begin : g_row_check
    assert property (@(posedge clk) disable iff (!rst_n) done && reason == ReasonOk |->
        row_weight_q[row] <= RW_BITS'(cnp_kind_q == KL_CNP_EMS ? EMS_MAX_RW : MAX_RW))
    else $error("kl_regs_commit: accepted a row of %0d for this check node", row_weight_q[row]);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
