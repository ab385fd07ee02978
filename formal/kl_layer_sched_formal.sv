// Proof harness of the pass scheduler with the real front end, writeback and syndrome passes
module kl_layer_sched_formal
  import kl_pkg::*;
  import kl_layer_pkg::*;
#(
    parameter int unsigned Layers = 3,
    parameter int unsigned Columns = 4,
    parameter int unsigned MaxDc = 4,
    // slots from this number up are never loaded
    parameter int unsigned Slots = DEC_SLOTS,
    parameter bit Aborts = 1'b1,
    // check-node kind of every frame, T-EMS when set
    parameter bit Tems = 1'b0,
    // block rows of each column of the only code loaded, or any code when zero
    parameter logic [Columns*Layers-1:0] Code = '0,
    // One frame in slot 0 from cycle 2, the CNP taking every row that fits, and no
    // convergence, so that there is one trace. By cycle ReachBy it must have held a pass on
    // each other half of a weight-3 edge and read a message that a pass wrote. Zero leaves
    // the environment free.
    parameter int unsigned ReachBy = 0
) (
    input logic                                                 clk,
    input logic      [DEC_SLOTS-1:0][  Columns-1:0][Layers-1:0] code_rows,
    input logic      [DEC_SLOTS-1:0][ITER_BITS-1:0]             code_iter_limit,
    input logic      [DEC_SLOTS-1:0]                            slot_load,
    input logic      [DEC_SLOTS-1:0]                            slot_loaded,
    input kl_abort_t                                            job_abort,
    input logic      [DEC_SLOTS-1:0]                            end_taken,
    input logic      [DEC_SLOTS-1:0]                            slot_release,
    input logic                                                 rsv_ready,
    // the syndrome weight matters only as zero or not
    input logic      [DEC_SLOTS-1:0]                            syn_failed
);

  localparam int unsigned Entries = Layers * Columns;
  localparam int unsigned Records = 4;
  localparam int unsigned DcSlots = 1 << RW_BITS;
  // the VNU answers a decision read 26 cycles after its first beat
  localparam int unsigned VnuDelay = OUT_DEC_WRITE_AT - 1 - (OUT_LLR_READ_AT + 2);

  localparam kl_cnp_kind_t Kind = Tems ? KL_CNP_TEMS : KL_CNP_EMS;

  typedef logic [Layers-1:0] rows_t;
  typedef kl_cd_t by_dc_t[DcSlots];
  typedef kl_cd_t by_edge_t[DcSlots*DcSlots];

  // earliest and latest output start of a row, whatever the kind's edge order
  function automatic by_dc_t first_out_table();
    by_dc_t table_out;
    for (int unsigned dc = 0; dc < DcSlots; dc++) begin
      table_out[dc] = '0;
      if (dc >= KL_CFG.min_row_weight && dc <= MaxDc) begin
        table_out[dc] = '1;
        for (int unsigned k = 0; k < dc; k++) begin
          if (kl_kind_out_start(Kind, dc, k) < table_out[dc])
            table_out[dc] = CD_BITS'(kl_kind_out_start(Kind, dc, k));
        end
      end
    end
    return table_out;
  endfunction

  function automatic by_dc_t last_out_table();
    by_dc_t table_out;
    for (int unsigned dc = 0; dc < DcSlots; dc++) begin
      table_out[dc] = '0;
      if (dc >= KL_CFG.min_row_weight && dc <= MaxDc) begin
        for (int unsigned k = 0; k < dc; k++) begin
          if (kl_kind_out_start(Kind, dc, k) > table_out[dc])
            table_out[dc] = CD_BITS'(kl_kind_out_start(Kind, dc, k));
        end
      end
    end
    return table_out;
  endfunction

  // output beat 0 of each edge, counted from the issue
  function automatic by_edge_t out_at_table();
    by_edge_t table_out;
    for (int unsigned dc = 0; dc < DcSlots; dc++) begin
      for (int unsigned k = 0; k < DcSlots; k++) begin
        table_out[dc*DcSlots+k] = '0;
        if (dc >= KL_CFG.min_row_weight && dc <= MaxDc && k < dc) begin
          table_out[dc*DcSlots+k] = CD_BITS'(LEAD + kl_kind_out_start(Kind, dc, k));
        end
      end
    end
    return table_out;
  endfunction

  localparam by_dc_t FirstOut = first_out_table();
  localparam by_dc_t LastOut = last_out_table();
  localparam by_edge_t OutAt = out_at_table();

  function automatic logic [RW_BITS-1:0] count_rows(rows_t rows);
    logic [RW_BITS-1:0] count;
    count = '0;
    for (int row = 0; row < Layers; row++) begin
      count = count + RW_BITS'(rows[row]);
    end
    return count;
  endfunction

  // Link of the entry of a column at a block row, as the commit and the job intake build it
  function automatic kl_link_t link_of(rows_t rows, int unsigned row, int unsigned col);
    kl_link_t link;
    logic found_lo;
    link = '0;
    link.col = COL_BITS'(col);
    link.coef = kl_sym_t'(1);
    link.three = count_rows(rows) == RW_BITS'(3);
    link.half = kl_half_t'(count_rows(rows & rows_t'((1 << row) - 1)));
    found_lo = 1'b0;
    for (int other = 0; other < Layers; other++) begin
      if (rows[other] && other != row) begin
        if (!found_lo) link.other_lo = ROW_BITS'(other);
        link.other_hi = ROW_BITS'(other);
        found_lo = 1'b1;
      end
    end
    link.upper = (rows >> (row + 1)) == '0;
    return link;
  endfunction

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // codes of the slots
  rows_t [DEC_SLOTS-1:0][Columns-1:0] rows_q;
  logic [DEC_SLOTS-1:0][ITER_BITS-1:0] iter_limit_q;
  logic [DEC_SLOTS-1:0] loading_q;
  logic [DEC_SLOTS-1:0] slot_idle;
  logic [DEC_SLOTS-1:0] slot_decoding;
  kl_slot_cfg_t [DEC_SLOTS-1:0] slot_cfg;
  kl_link_t [DEC_SLOTS-1:0][Entries-1:0] links;

  for (genvar slot = 0; slot < DEC_SLOTS; slot++) begin : g_code
    logic [Layers-1:0][RW_BITS-1:0] weight;
    logic [RW_BITS-1:0] column_weight;
    logic code_ok;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        loading_q[slot] <= 1'b0;
      end else begin
        if (slot_load[slot]) begin
          rows_q[slot]       <= code_rows[slot];
          iter_limit_q[slot] <= code_iter_limit[slot];
          loading_q[slot]    <= 1'b1;
        end
        if (slot_loaded[slot]) loading_q[slot] <= 1'b0;
      end
    end

    // the code offered at a load has columns of weight 2 or 3 and rows of weight 3 to MaxDc
    always_comb begin
      code_ok = code_iter_limit[slot] != '0 && code_iter_limit[slot] <= ITER_BITS'(KL_CFG.max_iter);
      column_weight = '0;
      for (int row = 0; row < Layers; row++) begin
        weight[row] = '0;
        for (int col = 0; col < Columns; col++) begin
          weight[row] = weight[row] + RW_BITS'(code_rows[slot][col][row]);
        end
        if (weight[row] < RW_BITS'(KL_CFG.min_row_weight) || weight[row] > RW_BITS'(MaxDc))
          code_ok = 1'b0;
      end
      for (int col = 0; col < Columns; col++) begin
        column_weight = count_rows(code_rows[slot][col]);
        if (column_weight < RW_BITS'(2) || column_weight > RW_BITS'(3)) code_ok = 1'b0;
      end
    end

    if (Code != '0) begin : g_fixed
      env_code :
      assume property (@(posedge clk) disable iff (!rst_n) !slot_load[slot] || code_rows[slot] == Code);
    end

    env_load :
    assume property (@(posedge clk) disable iff (!rst_n)
        !slot_load[slot] || (slot_idle[slot] && slot < Slots && code_ok));
    env_loaded :
    assume property (@(posedge clk) disable iff (!rst_n) !slot_loaded[slot] || loading_q[slot]);

    // entries by row, then column
    always_comb begin
      int unsigned entry;
      slot_cfg[slot] = '0;
      slot_cfg[slot].job = kl_job_t'(slot);
      slot_cfg[slot].iter_limit = iter_limit_q[slot];
      slot_cfg[slot].kind = Kind;
      slot_cfg[slot].z = Z_BITS'(LANES);
      slot_cfg[slot].q = Q_BITS'(1);
      slot_cfg[slot].nb = (COL_BITS + 1)'(Columns);
      slot_cfg[slot].mb = (ROW_BITS + 1)'(Layers);
      links[slot] = '0;
      entry = 0;
      for (int row = 0; row < Layers; row++) begin
        slot_cfg[slot].row_base[row] = ENTRY_BITS'(entry);
        for (int col = 0; col < Columns; col++) begin
          if (rows_q[slot][col][row]) begin
            links[slot][entry] = link_of(rows_q[slot][col], row, col);
            entry = entry + 1;
          end
        end
        slot_cfg[slot].row_weight[row] = RW_BITS'(entry) - RW_BITS'(slot_cfg[slot].row_base[row]);
      end
      slot_cfg[slot].e16 = E16_BITS'(entry);
    end
  end

  function automatic kl_link_t table_read(kl_link_t [DEC_SLOTS-1:0][Entries-1:0] table_links,
                                          kl_dslot_t slot, logic [ENTRY_BITS-1:0] index);
    return {1'b0, index} < (ENTRY_BITS + 1)'(Entries) ? table_links[slot][index] : '0;
  endfunction

  // scheduler
  logic [DEC_SLOTS-1:0] end_valid;
  kl_status_t [DEC_SLOTS-1:0] end_status;
  logic [DEC_SLOTS-1:0][ITER_BITS-1:0] end_iters;
  logic [DEC_SLOTS-1:0][WEIGHT_BITS-1:0] end_weight;
  logic [DEC_SLOTS-1:0][ENTRY_BITS-1:0] eng_index;
  kl_link_t [DEC_SLOTS-1:0] eng_link;
  logic rsv_valid;
  logic [RW_BITS-1:0] rsv_dc;
  kl_cnp_kind_t rsv_kind;
  logic issue;
  kl_pass_t issue_pass;
  logic [PASS_TAG_BITS-1:0] lookup_tag;
  kl_pass_t lookup_pass;
  logic [TAGS-1:0] live;
  logic [DEC_SLOTS-1:0][MAX_MB-1:0] processed;
  logic [DEC_SLOTS-1:0] syn_start;
  logic [DEC_SLOTS-1:0] syn_cancel;
  logic [DEC_SLOTS-1:0] syn_done;
  logic [DEC_SLOTS-1:0] syn_reading;
  logic [DEC_SLOTS-1:0][WEIGHT_BITS-1:0] syn_weight;
  logic chk_fe_read;
  logic chk_fe_read2;
  kl_dslot_t chk_fe_slot;
  logic [ROW_BITS-1:0] chk_fe_layer;
  logic [ROW_BITS-1:0] chk_fe_layer2;
  logic chk_be_read;
  logic chk_be_read2;
  kl_dslot_t chk_be_slot;
  logic [ROW_BITS-1:0] chk_be_layer;
  logic [ROW_BITS-1:0] chk_be_layer2;
  kl_dslot_t chk_msg_slot;
  logic [ROW_BITS-1:0] chk_msg_layer;
  logic wr_msg_en;
  logic dec_wr_en;
  kl_dslot_t dec_wr_slot;
  kl_lane_ctl_t cnp_ctl;

  for (genvar slot = 0; slot < DEC_SLOTS; slot++) begin : g_eng_link
    assign eng_link[slot]   = table_read(links, kl_dslot_t'(slot), eng_index[slot]);
    assign syn_weight[slot] = WEIGHT_BITS'(syn_failed[slot]);
  end

  kl_layer_sched u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_load    (slot_load),
      .slot_loaded  (slot_loaded),
      .slot_cfg     (slot_cfg),
      .slot_idle    (slot_idle),
      .slot_decoding(slot_decoding),
      .job_abort    (job_abort),
      .end_valid    (end_valid),
      .end_status   (end_status),
      .end_iters    (end_iters),
      .end_weight   (end_weight),
      .end_taken    (end_taken),
      .slot_release (slot_release),
      .eng_index    (eng_index),
      .eng_link     (eng_link),
      .rsv_valid    (rsv_valid),
      .rsv_dc       (rsv_dc),
      .rsv_kind     (rsv_kind),
      .rsv_ready    (rsv_ready),
      .issue        (issue),
      .issue_pass   (issue_pass),
      .lookup_tag   (lookup_tag),
      .lookup_pass  (lookup_pass),
      .live         (live),
      .processed    (processed),
      .syn_start    (syn_start),
      .syn_cancel   (syn_cancel),
      .syn_done     (syn_done),
      .syn_weight   (syn_weight),
      .syn_reading  (syn_reading),
      .chk_fe_read  (chk_fe_read),
      .chk_fe_read2 (chk_fe_read2),
      .chk_fe_slot  (chk_fe_slot),
      .chk_fe_layer (chk_fe_layer),
      .chk_fe_layer2(chk_fe_layer2),
      .chk_be_read  (chk_be_read),
      .chk_be_read2 (chk_be_read2),
      .chk_be_slot  (chk_be_slot),
      .chk_be_layer (chk_be_layer),
      .chk_be_layer2(chk_be_layer2),
      .chk_msg_write(wr_msg_en),
      .chk_msg_slot (chk_msg_slot),
      .chk_msg_layer(chk_msg_layer),
      .chk_dec_write(dec_wr_en),
      .chk_dec_slot (dec_wr_slot),
      .chk_cnp_ctl  (cnp_ctl)
  );

  // The checks see only the scheduler's ports, so the harness holds them with the rows of its build.
  kl_layer_sched_props #(
      .Slots(Slots),
      .Rows (Layers)
  ) u_props (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_loaded  (slot_loaded),
      .slot_cfg     (slot_cfg),
      .issue        (issue),
      .issue_pass   (issue_pass),
      .syn_start    (syn_start),
      .syn_cancel   (syn_cancel),
      .syn_reading  (syn_reading),
      .chk_fe_read  (chk_fe_read),
      .chk_fe_read2 (chk_fe_read2),
      .chk_fe_slot  (chk_fe_slot),
      .chk_fe_layer (chk_fe_layer),
      .chk_fe_layer2(chk_fe_layer2),
      .chk_be_read  (chk_be_read),
      .chk_be_read2 (chk_be_read2),
      .chk_be_slot  (chk_be_slot),
      .chk_be_layer (chk_be_layer),
      .chk_be_layer2(chk_be_layer2),
      .chk_msg_write(wr_msg_en),
      .chk_msg_slot (chk_msg_slot),
      .chk_msg_layer(chk_msg_layer),
      .chk_dec_write(dec_wr_en),
      .chk_dec_slot (dec_wr_slot)
  );

  // front end, message data left out
  kl_dslot_t fe_ent_slot;
  logic [ENTRY_BITS-1:0] fe_ent_index;
  kl_link_t fe_link;
  logic fe_llr_en;
  logic [CTX_BITS-1:0] fe_llr_ctx;
  kl_bank_addr_t fe_llr_addr;
  logic fe_msg_en;
  logic fe_msg_en2;
  kl_dslot_t fe_msg_slot;
  kl_half_t fe_msg_half;
  kl_half_t fe_msg_half2;
  kl_bank_addr_t fe_msg_addr;
  kl_lane_ctl_t msg_intr_ctl;
  kl_vn_llr_t [LANES-1:0] msg_intr_llr;
  kl_msg_t [LANES-1:0] msg_other;
  logic [LANES-1:0] msg_uniform;
  kl_msg_t [LANES-1:0] msg_other2;
  logic [LANES-1:0] msg_uniform2;
  logic [LANES-1:0] msg_shorten;
  kl_cost_t msg_offset;
  kl_sym_t mul_coef;
  kl_cost_t cnp_offset;

  assign fe_link = table_read(links, fe_ent_slot, fe_ent_index);

  kl_layer_front u_front (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue       (issue),
      .issue_pass  (issue_pass),
      .slot_cfg    (slot_cfg),
      .processed   (processed),
      .live        (live),
      .ent_slot    (fe_ent_slot),
      .ent_index   (fe_ent_index),
      .ent_link    (fe_link),
      .llr_en      (fe_llr_en),
      .llr_ctx     (fe_llr_ctx),
      .llr_addr    (fe_llr_addr),
      .llr_data    ('0),
      .msg_en      (fe_msg_en),
      .msg_en2     (fe_msg_en2),
      .msg_slot    (fe_msg_slot),
      .msg_half    (fe_msg_half),
      .msg_half2   (fe_msg_half2),
      .msg_addr    (fe_msg_addr),
      .msg_data    ('0),
      .msg_data2   ('0),
      .intr_ctl    (msg_intr_ctl),
      .intr_llr    (msg_intr_llr),
      .vnu_other   (msg_other),
      .vnu_uniform (msg_uniform),
      .vnu_other2  (msg_other2),
      .vnu_uniform2(msg_uniform2),
      .vnu_shorten (msg_shorten),
      .vnu_offset  (msg_offset),
      .mul_coef    (mul_coef),
      .cnp_offset  (cnp_offset),
      .chk_read    (chk_fe_read),
      .chk_read2   (chk_fe_read2),
      .chk_slot    (chk_fe_slot),
      .chk_layer   (chk_fe_layer),
      .chk_layer2  (chk_fe_layer2)
  );

  // CNP, as its reservation table and output sequencer behave
  // A row is taken only if its outputs start after those of the rows before it have ended.
  logic [Records-1:0] row_valid_q;
  logic [Records-1:0][PASS_TAG_BITS-1:0] row_tag_q;
  logic [Records-1:0][RW_BITS-1:0] row_dc_q;
  kl_cd_t [Records-1:0] row_age_q;
  logic [Records-1:0] row_fits;
  logic [Records-1:0] row_free;
  logic [Records-1:0] row_out;
  logic [Records-1:0][RW_BITS-1:0] row_edge;

  for (genvar record = 0; record < Records; record++) begin : g_row
    logic taken;

    assign row_fits[record] = !row_valid_q[record] || FirstOut[rsv_dc] + row_age_q[record] >=
        LastOut[row_dc_q[record]] + CD_BITS'(MSG_LEN);
    assign row_free[record] = !row_valid_q[record];

    always_comb begin
      row_out[record]  = 1'b0;
      row_edge[record] = '0;
      for (int k = 0; k < MaxDc; k++) begin
        if (row_valid_q[record] && RW_BITS'(k) < row_dc_q[record] &&
            row_age_q[record] == OutAt[{row_dc_q[record], RW_BITS'(k)}]) begin
          row_out[record]  = 1'b1;
          row_edge[record] = RW_BITS'(k);
        end
      end
    end

    always_comb begin
      taken = issue && row_free[record];
      for (int lower = 0; lower < record; lower++) begin
        if (row_free[lower]) taken = 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        row_valid_q[record] <= 1'b0;
        row_age_q[record]   <= '0;
      end else if (taken) begin
        row_valid_q[record] <= 1'b1;
        row_tag_q[record]   <= issue_pass.tag;
        row_dc_q[record]    <= issue_pass.dc;
        row_age_q[record]   <= CD_BITS'(1);
      end else if (row_valid_q[record]) begin
        row_age_q[record] <= row_age_q[record] + 1'b1;
        if (row_age_q[record] == CD_BITS'(LEAD) + LastOut[row_dc_q[record]] + CD_BITS'(MSG_LEN - 1))
        begin
          row_valid_q[record] <= 1'b0;
        end
      end
    end
  end

  env_rsv :
  assume property (@(posedge clk) disable iff (!rst_n) !rsv_ready || (&row_fits && |row_free));

  always_comb begin
    cnp_ctl = '0;
    for (int record = 0; record < Records; record++) begin
      if (row_out[record]) begin
        cnp_ctl.valid    = 1'b1;
        cnp_ctl.edge_idx = row_edge[record];
        cnp_ctl.dc       = row_dc_q[record];
        cnp_ctl.tag      = row_tag_q[record];
      end
    end
  end

  // one trace
  logic [9:0] cycle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle_q <= '0;
    else if (cycle_q != '1) cycle_q <= cycle_q + 1'b1;
  end

  if (ReachBy != 0) begin : g_pinned
    env_pinned :
    assume property (@(posedge clk) disable iff (!rst_n)
        slot_load == DEC_SLOTS'(cycle_q == 10'd0) && slot_loaded == DEC_SLOTS'(cycle_q == 10'd1) &&
        code_iter_limit[0] == ITER_BITS'(KL_CFG.max_iter) && syn_failed == '1 && !job_abort.valid &&
        rsv_ready == (&row_fits && |row_free));
  end

  if (!Aborts) begin : g_no_abort
    env_no_abort :
    assume property (@(posedge clk) disable iff (!rst_n) !job_abort.valid);
  end

  // VNU decisions, one beat per decision edge
  logic [VnuDelay-1:0] vnu_q;
  kl_lane_ctl_t dec_intr_ctl;
  kl_lane_ctl_t dec_ctl;

  always_ff @(posedge clk) begin
    if (!rst_n) vnu_q <= '0;
    else vnu_q <= {vnu_q[VnuDelay-2:0], dec_intr_ctl.valid && dec_intr_ctl.beat == '0};
  end

  always_comb begin
    dec_ctl       = '0;
    dec_ctl.valid = vnu_q[VnuDelay-1];
  end

  // writeback, message data left out
  kl_dslot_t be_ent_slot;
  logic [ENTRY_BITS-1:0] be_ent_index;
  kl_link_t be_link;
  kl_lane_ctl_t div_ctl;
  kl_lane_pairs_t div_pair;
  kl_found_t [LANES-1:0] div_found;
  kl_sym_t div_coef;
  kl_dslot_t wr_msg_slot;
  kl_half_t wr_msg_half;
  kl_bank_addr_t wr_msg_addr;
  kl_msg_t [LANES-1:0] wr_msg_data;
  logic be_llr_en;
  logic [CTX_BITS-1:0] be_llr_ctx;
  kl_bank_addr_t be_llr_addr;
  logic be_msg_en;
  logic be_msg_en2;
  kl_dslot_t be_msg_slot;
  kl_half_t be_msg_half;
  kl_half_t be_msg_half2;
  kl_bank_addr_t be_msg_addr;
  kl_vn_llr_t [LANES-1:0] dec_intr_llr;
  kl_msg_t [LANES-1:0] dec_new;
  kl_msg_t [LANES-1:0] dec_other;
  logic [LANES-1:0] dec_uniform;
  kl_msg_t [LANES-1:0] dec_other2;
  logic [LANES-1:0] dec_uniform2;
  logic [LANES-1:0] dec_shorten;
  kl_cost_t dec_offset;
  kl_bank_addr_t dec_wr_addr;
  kl_sym_t [LANES-1:0] dec_wr_data;

  assign be_link = table_read(links, be_ent_slot, be_ent_index);

  kl_layer_back u_back (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_cfg       (slot_cfg),
      .processed      (processed),
      .live           (live),
      .lookup_tag     (lookup_tag),
      .lookup_pass    (lookup_pass),
      .ent_slot       (be_ent_slot),
      .ent_index      (be_ent_index),
      .ent_link       (be_link),
      .cnp_ctl        (cnp_ctl),
      .cnp_pair       ('0),
      .cnp_found      ('0),
      .div_ctl        (div_ctl),
      .div_pair       (div_pair),
      .div_found      (div_found),
      .div_coef       (div_coef),
      .quot_ctl       ('0),
      .quot_pair      ('0),
      .quot_found     ('0),
      .wr_en          (wr_msg_en),
      .wr_slot        (wr_msg_slot),
      .wr_half        (wr_msg_half),
      .wr_addr        (wr_msg_addr),
      .wr_data        (wr_msg_data),
      .llr_en         (be_llr_en),
      .llr_ctx        (be_llr_ctx),
      .llr_addr       (be_llr_addr),
      .llr_data       ('0),
      .msg_en         (be_msg_en),
      .msg_en2        (be_msg_en2),
      .msg_slot       (be_msg_slot),
      .msg_half       (be_msg_half),
      .msg_half2      (be_msg_half2),
      .msg_addr       (be_msg_addr),
      .msg_data       ('0),
      .msg_data2      ('0),
      .intr_ctl       (dec_intr_ctl),
      .intr_llr       (dec_intr_llr),
      .vnu_new        (dec_new),
      .vnu_other      (dec_other),
      .vnu_uniform    (dec_uniform),
      .vnu_other2     (dec_other2),
      .vnu_uniform2   (dec_uniform2),
      .vnu_shorten    (dec_shorten),
      .vnu_offset     (dec_offset),
      .dec_ctl        (dec_ctl),
      .dec_sym        ('0),
      .dec_wr_en      (dec_wr_en),
      .dec_wr_slot    (dec_wr_slot),
      .dec_wr_addr    (dec_wr_addr),
      .dec_wr_data    (dec_wr_data),
      .chk_read       (chk_be_read),
      .chk_read2      (chk_be_read2),
      .chk_read_slot  (chk_be_slot),
      .chk_read_layer (chk_be_layer),
      .chk_read_layer2(chk_be_layer2),
      .chk_write_slot (chk_msg_slot),
      .chk_write_layer(chk_msg_layer)
  );

  // syndrome passes, weight left free
  for (genvar slot = 0; slot < DEC_SLOTS; slot++) begin : g_syn
    logic [ENTRY_BITS-1:0] syn_index;
    logic syn_rd_en;
    kl_bank_addr_t syn_rd_addr;
    logic [WEIGHT_BITS-1:0] syn_sum;

    kl_layer_syn u_syn (
        .clk      (clk),
        .rst_n    (rst_n),
        .cfg      (slot_cfg[slot]),
        .start    (syn_start[slot]),
        .cancel   (syn_cancel[slot]),
        .ent_index(syn_index),
        .ent_link ('0),
        .rd_en    (syn_rd_en),
        .rd_addr  (syn_rd_addr),
        .rd_data  ('0),
        .reading  (syn_reading[slot]),
        .done     (syn_done[slot]),
        .weight   (syn_sum)
    );
  end

  // reach of the bound
  // These peek into the scheduler, because a held pass shows at its ports only as a late issue.
  logic [DEC_SLOTS-1:0] held_lo;
  logic [DEC_SLOTS-1:0] held_hi;

  for (genvar slot = 0; slot < DEC_SLOTS; slot++) begin : g_reach
    assign held_lo[slot] = u_dut.eng_fetch_q[slot] && u_dut.eng_three_q[slot] &&
        u_dut.g_engine[slot].lo_term != '0;
    assign held_hi[slot] = u_dut.eng_fetch_q[slot] && u_dut.eng_three_q[slot] &&
        u_dut.g_engine[slot].hi_term != '0;
  end

  logic seen_lo_q;
  logic seen_hi_q;
  logic seen_read_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_lo_q   <= 1'b0;
      seen_hi_q   <= 1'b0;
      seen_read_q <= 1'b0;
    end else begin
      seen_lo_q   <= seen_lo_q || |held_lo;
      seen_hi_q   <= seen_hi_q || |held_hi;
      seen_read_q <= seen_read_q || chk_fe_read;
    end
  end

  if (ReachBy != 0) begin : g_reached
    ls_reached :
    assert property (@(posedge clk) disable iff (!rst_n)
        cycle_q != 10'(ReachBy) || (seen_lo_q && seen_hi_q && seen_read_q));
  end

endmodule
