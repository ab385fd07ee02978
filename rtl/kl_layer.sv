// Frame side of the layered decoder: jobs, memories, scheduler, writeback, syndrome and
// output. Two frames sit in two decoder slots and interleave layer by layer through one
// datapath, whose units all have fixed latencies, so every memory access of a pass has
// its own time slot and the CNP reservation is the only flow control.
module kl_layer
  import kl_pkg::*;
  import kl_layer_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter type req_t = kl_dec_req_t,
    parameter type unload_t = kl_unload_req_t,
    parameter int unsigned Lead = LEAD
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  kl_code_table_t               codes,
    output kl_entry_req_t                entry_req,
    output logic                         entry_req_valid,
    input  logic                         entry_req_ready,
    input  kl_entry_rsp_t                entry_rsp,
    input  logic                         entry_rsp_valid,
    input  kl_ctx_wr_t                   ctx_wr,
    input  logic                         ctx_wr_valid,
    input  kl_ctx_start_t                ctx_start,
    input  kl_cost_wr_t                  cost_wr,
    input  logic                         cost_wr_valid,
    output logic                         cost_wr_ready,
    output logic                         cost_wr_idle,
    input  req_t                         dec_req,
    input  logic                         dec_req_valid,
    output logic                         dec_req_ready,
    /* verilator lint_off SYMRSVDWORD */  // the port name is fixed by the block's interface
    input  kl_abort_t                    abort,
    /* verilator lint_on SYMRSVDWORD */
    output kl_ctx_free_t                 ctx_free,
    output unload_t                      unload_req,
    output logic                         unload_req_valid,
    input  logic                         unload_req_ready,
    output kl_sym_beat_t                 unload_data,
    output logic                         unload_data_valid,
    input  logic                         unload_data_ready,
    output logic                         busy,
    output kl_lane_ctl_t                 msg_intr_ctl,
    output kl_vn_llr_t     [  LANES-1:0] msg_intr_llr,
    output logic                         msg_intr_costs,
    output kl_lane_costs_t               msg_intr_cost,
    output kl_msg_t        [  LANES-1:0] msg_other,
    output logic           [  LANES-1:0] msg_uniform,
    output kl_msg_t        [  LANES-1:0] msg_other2,
    output logic           [  LANES-1:0] msg_uniform2,
    output logic           [  LANES-1:0] msg_shorten,
    output kl_cost_t                     msg_offset,
    output kl_sym_t                      mul_coef,
    output logic                         rsv_valid,
    output logic           [RW_BITS-1:0] rsv_dc,
    output kl_cnp_kind_t                 rsv_kind,
    input  logic                         rsv_ready,
    output kl_cost_t                     cnp_offset,
    input  kl_lane_ctl_t                 cnp_ctl,
    input  kl_lane_pairs_t               cnp_pair,
    input  kl_found_t      [  LANES-1:0] cnp_found,
    output kl_lane_ctl_t                 div_ctl,
    output kl_lane_pairs_t               div_pair,
    output kl_found_t      [  LANES-1:0] div_found,
    output kl_sym_t                      div_coef,
    input  kl_lane_ctl_t                 quot_ctl,
    input  kl_lane_pairs_t               quot_pair,
    input  kl_found_t      [  LANES-1:0] quot_found,
    output kl_lane_ctl_t                 dec_intr_ctl,
    output kl_vn_llr_t     [  LANES-1:0] dec_intr_llr,
    output logic                         dec_intr_costs,
    output kl_lane_costs_t               dec_intr_cost,
    output kl_msg_t        [  LANES-1:0] dec_new,
    output kl_msg_t        [  LANES-1:0] dec_other,
    output logic           [  LANES-1:0] dec_uniform,
    output kl_msg_t        [  LANES-1:0] dec_other2,
    output logic           [  LANES-1:0] dec_uniform2,
    output logic           [  LANES-1:0] dec_shorten,
    output kl_cost_t                     dec_offset,
    input  kl_lane_ctl_t                 dec_ctl,
    input  kl_sym_t        [  LANES-1:0] dec_sym
);

  if (Lead != LEAD) begin : g_lead_check
    $error("kl_layer: the CNP lead must be %0d, the front end's depth", LEAD);
  end

  if (!kl_ram_phases_apart()) begin : g_phase_check
    $error(
        "kl_layer: a T-EMS output delay of %0d puts a writeback access on a front end read",
        KL_CFG.tems_out_delay
    );
  end

  // slot state
  logic [DEC_SLOTS-1:0] slot_idle;
  logic [DEC_SLOTS-1:0] slot_decoding;
  logic [DEC_SLOTS-1:0] slot_load;
  logic [DEC_SLOTS-1:0] slot_loaded;
  kl_slot_cfg_t [DEC_SLOTS-1:0] slot_cfg;
  logic [DEC_SLOTS-1:0] end_valid;
  kl_status_t [DEC_SLOTS-1:0] end_status;
  logic [DEC_SLOTS-1:0][ITER_BITS-1:0] end_iters;
  logic [DEC_SLOTS-1:0][WEIGHT_BITS-1:0] end_weight;
  logic [DEC_SLOTS-1:0] end_taken;
  logic [DEC_SLOTS-1:0] slot_release;
  logic out_busy;

  // entry tables
  kl_dslot_t fe_ent_slot;
  logic [ENTRY_BITS-1:0] fe_ent_index;
  kl_link_t fe_link;
  kl_dslot_t be_ent_slot;
  logic [ENTRY_BITS-1:0] be_ent_index;
  kl_link_t be_link;
  logic [DEC_SLOTS-1:0][ENTRY_BITS-1:0] eng_index;
  kl_link_t [DEC_SLOTS-1:0] eng_link;
  logic [DEC_SLOTS-1:0][ENTRY_BITS-1:0] syn_index;
  kl_link_t [DEC_SLOTS-1:0] syn_link;

  // passes
  logic issue;
  kl_pass_t issue_pass;
  logic [PASS_TAG_BITS-1:0] lookup_tag;
  kl_pass_t lookup_pass;
  logic [TAGS-1:0] live;
  logic [DEC_SLOTS-1:0][MAX_MB-1:0] processed;

  // syndrome
  logic [DEC_SLOTS-1:0] syn_start;
  logic [DEC_SLOTS-1:0] syn_cancel;
  logic [DEC_SLOTS-1:0] syn_done;
  logic [DEC_SLOTS-1:0][WEIGHT_BITS-1:0] syn_weight;
  logic [DEC_SLOTS-1:0] syn_reading;
  logic [DEC_SLOTS-1:0] syn_rd_en;
  kl_bank_addr_t [DEC_SLOTS-1:0] syn_rd_addr;
  logic [DEC_SLOTS-1:0] copy_rd_en;
  kl_bank_addr_t copy_rd_addr;
  logic [DEC_SLOTS-1:0] dec_rd_en;
  kl_bank_addr_t [DEC_SLOTS-1:0] dec_rd_addr;
  kl_sym_t [DEC_SLOTS-1:0][LANES-1:0] dec_rd_data;

  // memory ports
  logic [CONTEXTS-1:0] ctx_costs;
  logic fe_llr_en;
  logic fe_llr_high;
  logic fe_llr_costs;
  logic [CTX_BITS-1:0] fe_llr_ctx;
  kl_bank_addr_t fe_llr_addr;
  kl_ctx_word_t [LANES-1:0] fe_llr_data;
  logic fe_msg_en;
  logic fe_msg_en2;
  kl_dslot_t fe_msg_slot;
  kl_half_t fe_msg_half;
  kl_half_t fe_msg_half2;
  kl_bank_addr_t fe_msg_addr;
  kl_msg_t [LANES-1:0] fe_msg_data;
  kl_msg_t [LANES-1:0] fe_msg_data2;
  logic be_llr_en;
  logic be_llr_high;
  logic be_llr_costs;
  logic [CTX_BITS-1:0] be_llr_ctx;
  kl_bank_addr_t be_llr_addr;
  kl_ctx_word_t [LANES-1:0] be_llr_data;
  logic be_msg_en;
  logic be_msg_en2;
  kl_dslot_t be_msg_slot;
  kl_half_t be_msg_half;
  kl_half_t be_msg_half2;
  kl_bank_addr_t be_msg_addr;
  kl_msg_t [LANES-1:0] be_msg_data;
  kl_msg_t [LANES-1:0] be_msg_data2;
  logic wr_msg_en;
  kl_dslot_t wr_msg_slot;
  kl_half_t wr_msg_half;
  kl_bank_addr_t wr_msg_addr;
  kl_msg_t [LANES-1:0] wr_msg_data;
  logic dec_wr_en;
  kl_dslot_t dec_wr_slot;
  kl_bank_addr_t dec_wr_addr;
  kl_sym_t [LANES-1:0] dec_wr_data;

  // checks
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

  kl_layer_jobs #(
      .Cfg  (Cfg),
      .req_t(req_t)
  ) u_jobs (
      .clk            (clk),
      .rst_n          (rst_n),
      .codes          (codes),
      .entry_req      (entry_req),
      .entry_req_valid(entry_req_valid),
      .entry_req_ready(entry_req_ready),
      .entry_rsp      (entry_rsp),
      .entry_rsp_valid(entry_rsp_valid),
      .dec_req        (dec_req),
      .dec_req_valid  (dec_req_valid),
      .dec_req_ready  (dec_req_ready),
      .ctx_costs      (ctx_costs),
      .slot_idle      (slot_idle),
      .slot_load      (slot_load),
      .slot_loaded    (slot_loaded),
      .slot_cfg       (slot_cfg),
      .fe_slot        (fe_ent_slot),
      .fe_index       (fe_ent_index),
      .fe_link        (fe_link),
      .be_slot        (be_ent_slot),
      .be_index       (be_ent_index),
      .be_link        (be_link),
      .eng_index      (eng_index),
      .eng_link       (eng_link),
      .syn_index      (syn_index),
      .syn_link       (syn_link)
  );

  kl_layer_sched #(
      .Cfg(Cfg)
  ) u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_load    (slot_load),
      .slot_loaded  (slot_loaded),
      .slot_cfg     (slot_cfg),
      .slot_idle    (slot_idle),
      .slot_decoding(slot_decoding),
      .job_abort    (abort),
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

  kl_layer_front #(
      .Cfg(Cfg)
  ) u_front (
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
      .llr_high    (fe_llr_high),
      .llr_costs   (fe_llr_costs),
      .llr_ctx     (fe_llr_ctx),
      .llr_addr    (fe_llr_addr),
      .llr_data    (fe_llr_data),
      .msg_en      (fe_msg_en),
      .msg_en2     (fe_msg_en2),
      .msg_slot    (fe_msg_slot),
      .msg_half    (fe_msg_half),
      .msg_half2   (fe_msg_half2),
      .msg_addr    (fe_msg_addr),
      .msg_data    (fe_msg_data),
      .msg_data2   (fe_msg_data2),
      .intr_ctl    (msg_intr_ctl),
      .intr_llr    (msg_intr_llr),
      .intr_costs  (msg_intr_costs),
      .intr_cost   (msg_intr_cost),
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

  kl_layer_back #(
      .Cfg(Cfg)
  ) u_back (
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
      .cnp_pair       (cnp_pair),
      .cnp_found      (cnp_found),
      .div_ctl        (div_ctl),
      .div_pair       (div_pair),
      .div_found      (div_found),
      .div_coef       (div_coef),
      .quot_ctl       (quot_ctl),
      .quot_pair      (quot_pair),
      .quot_found     (quot_found),
      .wr_en          (wr_msg_en),
      .wr_slot        (wr_msg_slot),
      .wr_half        (wr_msg_half),
      .wr_addr        (wr_msg_addr),
      .wr_data        (wr_msg_data),
      .llr_en         (be_llr_en),
      .llr_high       (be_llr_high),
      .llr_costs      (be_llr_costs),
      .llr_ctx        (be_llr_ctx),
      .llr_addr       (be_llr_addr),
      .llr_data       (be_llr_data),
      .msg_en         (be_msg_en),
      .msg_en2        (be_msg_en2),
      .msg_slot       (be_msg_slot),
      .msg_half       (be_msg_half),
      .msg_half2      (be_msg_half2),
      .msg_addr       (be_msg_addr),
      .msg_data       (be_msg_data),
      .msg_data2      (be_msg_data2),
      .intr_ctl       (dec_intr_ctl),
      .intr_llr       (dec_intr_llr),
      .intr_costs     (dec_intr_costs),
      .intr_cost      (dec_intr_cost),
      .vnu_new        (dec_new),
      .vnu_other      (dec_other),
      .vnu_uniform    (dec_uniform),
      .vnu_other2     (dec_other2),
      .vnu_uniform2   (dec_uniform2),
      .vnu_shorten    (dec_shorten),
      .vnu_offset     (dec_offset),
      .dec_ctl        (dec_ctl),
      .dec_sym        (dec_sym),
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

  kl_layer_mem #(
      .Cfg(Cfg)
  ) u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx_wr       (ctx_wr),
      .ctx_wr_valid (ctx_wr_valid),
      .ctx_start    (ctx_start),
      .cost_wr      (cost_wr),
      .cost_wr_valid(cost_wr_valid),
      .cost_wr_ready(cost_wr_ready),
      .cost_wr_idle (cost_wr_idle),
      .ctx_costs    (ctx_costs),
      .fe_llr_en    (fe_llr_en),
      .fe_llr_high  (fe_llr_high),
      .fe_llr_costs (fe_llr_costs),
      .fe_llr_ctx   (fe_llr_ctx),
      .fe_llr_addr  (fe_llr_addr),
      .fe_llr_data  (fe_llr_data),
      .be_llr_en    (be_llr_en),
      .be_llr_high  (be_llr_high),
      .be_llr_costs (be_llr_costs),
      .be_llr_ctx   (be_llr_ctx),
      .be_llr_addr  (be_llr_addr),
      .be_llr_data  (be_llr_data),
      .fe_msg_en    (fe_msg_en),
      .fe_msg_en2   (fe_msg_en2),
      .fe_msg_slot  (fe_msg_slot),
      .fe_msg_half  (fe_msg_half),
      .fe_msg_half2 (fe_msg_half2),
      .fe_msg_addr  (fe_msg_addr),
      .fe_msg_data  (fe_msg_data),
      .fe_msg_data2 (fe_msg_data2),
      .be_msg_en    (be_msg_en),
      .be_msg_en2   (be_msg_en2),
      .be_msg_slot  (be_msg_slot),
      .be_msg_half  (be_msg_half),
      .be_msg_half2 (be_msg_half2),
      .be_msg_addr  (be_msg_addr),
      .be_msg_data  (be_msg_data),
      .be_msg_data2 (be_msg_data2),
      .wr_msg_en    (wr_msg_en),
      .wr_msg_slot  (wr_msg_slot),
      .wr_msg_half  (wr_msg_half),
      .wr_msg_addr  (wr_msg_addr),
      .wr_msg_data  (wr_msg_data),
      .dec_wr_en    (dec_wr_en),
      .dec_wr_slot  (dec_wr_slot),
      .dec_wr_addr  (dec_wr_addr),
      .dec_wr_data  (dec_wr_data),
      .dec_rd_en    (dec_rd_en),
      .dec_rd_addr  (dec_rd_addr),
      .dec_rd_data  (dec_rd_data)
  );

  // syndrome passes, one per slot, sharing the decision read port with the copy
  for (genvar slot = 0; slot < DEC_SLOTS; slot++) begin : g_syn
    kl_layer_syn #(
        .Cfg(Cfg)
    ) u_syn (
        .clk      (clk),
        .rst_n    (rst_n),
        .cfg      (slot_cfg[slot]),
        .start    (syn_start[slot]),
        .cancel   (syn_cancel[slot]),
        .ent_index(syn_index[slot]),
        .ent_link (syn_link[slot]),
        .rd_en    (syn_rd_en[slot]),
        .rd_addr  (syn_rd_addr[slot]),
        .rd_data  (dec_rd_data[slot]),
        .reading  (syn_reading[slot]),
        .done     (syn_done[slot]),
        .weight   (syn_weight[slot])
    );

    assign dec_rd_en[slot]   = syn_rd_en[slot] || copy_rd_en[slot];
    assign dec_rd_addr[slot] = copy_rd_en[slot] ? copy_rd_addr : syn_rd_addr[slot];
  end

  kl_layer_out #(
      .Cfg     (Cfg),
      .unload_t(unload_t)
  ) u_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot_cfg         (slot_cfg),
      .end_valid        (end_valid),
      .end_status       (end_status),
      .end_iters        (end_iters),
      .end_weight       (end_weight),
      .end_taken        (end_taken),
      .slot_release     (slot_release),
      .copy_rd_en       (copy_rd_en),
      .copy_rd_addr     (copy_rd_addr),
      .dec_rd_data      (dec_rd_data),
      .ctx_free         (ctx_free),
      .unload_req       (unload_req),
      .unload_req_valid (unload_req_valid),
      .unload_req_ready (unload_req_ready),
      .unload_data      (unload_data),
      .unload_data_valid(unload_data_valid),
      .unload_data_ready(unload_data_ready),
      .busy             (out_busy)
  );

  assign busy = !(&slot_idle) || out_busy;

`ifndef SYNTHESIS
  // Decisions as written, to check that a frame ending with a zero syndrome is a codeword
  kl_sym_t shadow_q[DEC_SLOTS][LANES][VN_WORDS];
  logic [DEC_SLOTS-1:0] end_seen_q;

  always_ff @(posedge clk) begin
    if (dec_wr_en) begin
      for (int bank = 0; bank < LANES; bank++) begin
        shadow_q[dec_wr_slot][bank][dec_wr_addr[bank]] <= dec_wr_data[bank];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_seen_q <= '0;
    end else begin
      end_seen_q <= end_valid;
      for (int slot = 0; slot < DEC_SLOTS; slot++) begin
        if (end_valid[slot] && !end_seen_q[slot] && end_status[slot] == KL_ST_OK) begin
          /* verilator lint_off UNUSEDSIGNAL */  // the check needs only the code's shape
          kl_slot_cfg_t cfg;
          /* verilator lint_on UNUSEDSIGNAL */
          int unsigned  failures;
          cfg = slot_cfg[slot];
          failures = 0;
          for (int layer = 0; layer < int'(cfg.mb); layer++) begin
            for (int row = 0; row < int'(cfg.z); row++) begin
              kl_sym_t sum;
              sum = '0;
              for (int edge_index = 0; edge_index < int'(cfg.row_weight[layer]); edge_index++) begin
                /* verilator lint_off UNUSEDSIGNAL */  // the column links are not needed here
                kl_link_t link;
                /* verilator lint_on UNUSEDSIGNAL */
                int unsigned position;
                link = u_jobs.table_view[slot][int'(cfg.row_base[layer])+edge_index];
                position = row + int'(link.shift);
                if (position >= int'(cfg.z)) position -= int'(cfg.z);
                sum ^= kl_gf_mul(
                    link.coef,
                    shadow_q[slot][position[BEAT_BITS-1:0]][kl_pack_word(
                        link.col, PASS_BITS'(position>>BEAT_BITS))]
                );
              end
              if (sum != '0) failures++;
            end
          end
          assert (failures == 0)
          else
            $error(
                "kl_layer: slot %0d ended with a zero syndrome but %0d checks fail", slot, failures
            );
        end
      end
    end
  end

  // The decision path must read exactly the message words that the message path read for
  // the same edge, or the decision would not be the one of the messages at the end of the
  // iteration. We count the writes to every word and compare the counts that both reads see.
  int unsigned writes_q[DEC_SLOTS][HALVES][LANES][VN_WORDS];
  int unsigned seen_q[TAGS][MAX_RW][2];

  function automatic int unsigned write_count(kl_dslot_t slot, kl_half_t half, kl_bank_addr_t addr);
    int unsigned count;
    count = 0;
    for (int bank = 0; bank < LANES; bank++) begin
      count += writes_q[slot][half][bank][addr[bank]];
    end
    return count;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_q <= '{default: 0};
    end else if (wr_msg_en) begin
      for (int bank = 0; bank < LANES; bank++) begin
        writes_q[wr_msg_slot][wr_msg_half][bank][wr_msg_addr[bank]] <=
            writes_q[wr_msg_slot][wr_msg_half][bank][wr_msg_addr[bank]] + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fe_msg_en) begin
      seen_q[u_front.tag_q][u_front.edge_q][0] <=
          write_count(fe_msg_slot, fe_msg_half, fe_msg_addr);
    end
    if (fe_msg_en2) begin
      seen_q[u_front.tag_q][u_front.edge_q][1] <=
          write_count(fe_msg_slot, fe_msg_half2, fe_msg_addr);
    end
  end

  // Contexts between the start of their load and the job that decodes them
  logic [CONTEXTS-1:0] loading_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loading_q <= '0;
    end else begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (dec_req_valid && dec_req_ready && dec_req.ctx == CTX_BITS'(ctx)) loading_q[ctx] <= 1'b0;
        if (ctx_start.valid && ctx_start.ctx == CTX_BITS'(ctx)) loading_q[ctx] <= 1'b1;
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n)
      (!fe_llr_en || !loading_q[fe_llr_ctx]) && (!be_llr_en || !loading_q[be_llr_ctx]))
  else
    $error(
        "kl_layer: read of intrinsic context %0d while it is being loaded",
        fe_llr_en && loading_q[fe_llr_ctx] ? fe_llr_ctx : be_llr_ctx
    );

  assert property (@(posedge clk) disable iff (!rst_n) be_msg_en |-> write_count(
      be_msg_slot, be_msg_half, be_msg_addr
  ) == seen_q[u_back.write_edge_q.tag][u_back.write_edge_q.edge_idx][0])
  else
    $error(
        "kl_layer: decision read of slot %0d half %0d differs from the message read of its edge",
        be_msg_slot,
        be_msg_half
    );

  assert property (@(posedge clk) disable iff (!rst_n) be_msg_en2 |-> write_count(
      be_msg_slot, be_msg_half2, be_msg_addr
  ) == seen_q[u_back.write_edge_q.tag][u_back.write_edge_q.edge_idx][1])
  else
    $error(
        "kl_layer: decision read of slot %0d half %0d differs from the message read of its edge",
        be_msg_slot,
        be_msg_half2
    );

  assert property (@(posedge clk) disable iff (!rst_n) rsv_valid |-> rsv_dc >= RW_BITS'(KL_CFG.min_row_weight))
  else $error("kl_layer: reservation of a row of weight %0d", rsv_dc);

  assert property (@(posedge clk) disable iff (!rst_n) dec_req_valid && !dec_req_ready |=>
      dec_req_valid && $stable(
      dec_req
  ))
  else $error("kl_layer: decode request changed before it was taken");

  for (genvar slot = 0; slot < DEC_SLOTS; slot++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n) !(syn_rd_en[slot] && copy_rd_en[slot]))
    else $error("kl_layer: syndrome and copy read slot %0d at once", slot);

    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_wr_valid && slot_decoding[slot] |-> ctx_wr.ctx != slot_cfg[slot].ctx)
    else $error("kl_layer: context %0d written while slot %0d decodes from it", ctx_wr.ctx, slot);

    assert property (@(posedge clk) disable iff (!rst_n)
        cost_wr_valid && slot_decoding[slot] |-> cost_wr.ctx != slot_cfg[slot].ctx)
    else
      $error(
          "kl_layer: costs written to context %0d while slot %0d decodes from it", cost_wr.ctx, slot
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_start.valid && slot_decoding[slot] |-> ctx_start.ctx != slot_cfg[slot].ctx)
    else
      $error(
          "kl_layer: load of context %0d started while slot %0d decodes from it",
          ctx_start.ctx,
          slot
      );
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
