// Front end of the decoder passes. For every edge slot of an issued pass it looks up the
// base entry, reads the 16 VNs' intrinsics and the messages of the column's one or two
// other edges through the rotation, and starts the message path with one control word per
// beat. Every step is keyed on the edge slot's beat 0, so an edge's registers are reloaded
// only 16 cycles later. A cost slot reads both words of its VNs and hands four costs a
// lane to the intrinsic stage on every beat.
module kl_layer_front
  import kl_pkg::*;
  import kl_layer_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        issue,
    input  kl_pass_t                                    issue_pass,
    input  kl_slot_cfg_t   [ DEC_SLOTS-1:0]             slot_cfg,
    input  logic           [ DEC_SLOTS-1:0][MAX_MB-1:0] processed,
    input  logic           [      TAGS-1:0]             live,
    output kl_dslot_t                                   ent_slot,
    output logic           [ENTRY_BITS-1:0]             ent_index,
    input  kl_link_t                                    ent_link,
    output logic                                        llr_en,
    output logic                                        llr_high,
    output logic                                        llr_costs,
    output logic           [  CTX_BITS-1:0]             llr_ctx,
    output kl_bank_addr_t                               llr_addr,
    input  kl_ctx_word_t   [     LANES-1:0]             llr_data,
    output logic                                        msg_en,
    output logic                                        msg_en2,
    output kl_dslot_t                                   msg_slot,
    output kl_half_t                                    msg_half,
    output kl_half_t                                    msg_half2,
    output kl_bank_addr_t                               msg_addr,
    input  kl_msg_t        [     LANES-1:0]             msg_data,
    input  kl_msg_t        [     LANES-1:0]             msg_data2,
    output kl_lane_ctl_t                                intr_ctl,
    output kl_vn_llr_t     [     LANES-1:0]             intr_llr,
    output logic                                        intr_costs,
    output kl_lane_costs_t                              intr_cost,
    output kl_msg_t        [     LANES-1:0]             vnu_other,
    output logic           [     LANES-1:0]             vnu_uniform,
    output kl_msg_t        [     LANES-1:0]             vnu_other2,
    output logic           [     LANES-1:0]             vnu_uniform2,
    output logic           [     LANES-1:0]             vnu_shorten,
    output kl_cost_t                                    vnu_offset,
    output kl_sym_t                                     mul_coef,
    output kl_cost_t                                    cnp_offset,
    output logic                                        chk_read,
    output logic                                        chk_read2,
    output kl_dslot_t                                   chk_slot,
    output logic           [  ROW_BITS-1:0]             chk_layer,
    output logic           [  ROW_BITS-1:0]             chk_layer2
);

  localparam int unsigned Events = 32;
  localparam int unsigned CtlDelay = 4;
  localparam int unsigned AtLookup = 0;
  localparam int unsigned AtIndex = 1;
  localparam int unsigned AtShorten = AtIndex + 1;
  localparam int unsigned AtLlrRead = LLR_READ_AT - 1;
  localparam int unsigned AtLlrData = AtLlrRead + 1;
  localparam int unsigned AtHighRead = AtLlrRead + HIGH_READ_GAP;
  localparam int unsigned AtHighData = AtHighRead + 1;
  localparam int unsigned AtMsgRead = MSG_READ_AT - 1;
  localparam int unsigned AtMsgData = AtMsgRead + 1;
  localparam int unsigned AtCoefHold = 15;
  localparam int unsigned AtCoef = 29;
  localparam int unsigned AtOffset = 31;

  /* verilator lint_off UNUSEDSIGNAL */  // the layer of a pass only matters to the writeback
  kl_pass_t pass_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic active_q;
  logic [RW_BITS-1:0] edge_q;
  logic [BEAT_BITS-1:0] beat_q;
  kl_lane_ctl_t ctl;
  kl_lane_ctl_t [CtlDelay-1:0] ctl_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the oldest event is kept for a uniform shift
  logic [Events-1:0] event_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Events-1:0] at;

  // edge state
  /* verilator lint_off UNUSEDSIGNAL */  // the decision flag only matters to the writeback
  kl_link_t link_q;
  /* verilator lint_on UNUSEDSIGNAL */
  kl_dslot_t slot_q;
  logic [PASS_BITS-1:0] pass_index_q;
  logic [PASS_TAG_BITS-1:0] tag_q;
  logic [Z_BITS-1:0] z_q;
  logic [Q_BITS-1:0] q_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the front end uses only some fields of the slot
  kl_slot_cfg_t cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BEAT_BITS-1:0] rotation;
  kl_bank_addr_t addr;
  logic [LANES-1:0] shorten;

  logic [BEAT_BITS-1:0] rotation_q;
  kl_bank_addr_t addr_q;
  logic [LANES-1:0] shorten_q;
  logic other_done;
  logic other2_done;
  logic uniform_q;
  logic uniform2_q;
  logic second_q;
  logic msg_read_q;
  logic msg_read2_q;
  kl_half_t half_q;
  kl_half_t half2_q;
  logic [CTX_BITS-1:0] ctx_q;
  logic costs_q;
  kl_cost_t offset_q;
  logic [ROW_BITS-1:0] other_q;
  logic [ROW_BITS-1:0] other2_q;
  kl_sym_t coef_hold_q;
  kl_cost_t offset_hold_q;

  kl_vn_llr_t [LANES-1:0] llr_words;
  kl_vn_llr_t [LANES-1:0] llr_lanes;
  logic cost_load;
  logic [BEAT_BITS-1:0] cost_rotation_q;
  logic [LANES-1:0][HOLD_BITS-1:0] hold_q;
  logic [LANES-1:0][SLICE_BITS-1:0] slices;
  logic [LANES-1:0][SLICE_BITS-1:0] cost_lanes;
  kl_msg_t [LANES-1:0] msg_lanes;
  kl_msg_t [LANES-1:0] msg2_lanes;

  // beat sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q   <= '0;
      active_q <= 1'b0;
      edge_q   <= '0;
      beat_q   <= '0;
    end else if (issue) begin
      pass_q   <= issue_pass;
      active_q <= 1'b1;
      edge_q   <= '0;
      beat_q   <= '0;
    end else if (active_q) begin
      beat_q <= beat_q + 1'b1;
      if (beat_q == BEAT_BITS'(MSG_LEN - 1)) begin
        edge_q <= edge_q + 1'b1;
        if (edge_q == pass_q.dc - 1'b1) active_q <= 1'b0;
      end
    end
  end

  always_comb begin
    ctl.valid    = active_q;
    ctl.beat     = beat_q;
    ctl.edge_idx = edge_q;
    ctl.dc       = pass_q.dc;
    ctl.tag      = pass_q.tag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_q   <= '0;
      event_q <= '0;
    end else begin
      ctl_q   <= {ctl_q[CtlDelay-2:0], ctl};
      event_q <= {event_q[Events-2:0], active_q && beat_q == '0};
    end
  end

  assign at = {event_q[Events-2:0], active_q && beat_q == '0};

  // entry lookup
  assign ent_slot = pass_q.slot;
  assign ent_index = pass_q.base + ENTRY_BITS'(edge_q);

  always_ff @(posedge clk) begin
    if (at[AtLookup]) begin
      link_q       <= ent_link;
      slot_q       <= pass_q.slot;
      pass_index_q <= pass_q.pass;
      tag_q        <= pass_q.tag;
      z_q          <= slot_cfg[pass_q.slot].z;
      q_q          <= slot_cfg[pass_q.slot].q;
    end
  end

  // bank words and lane flags
  // Z and Z/16 are taken with the entry, because the bank word path from the slot's code
  // through the wrap compare misses the clock.
  assign cfg = slot_cfg[slot_q];
  assign other_done = {1'b0, link_q.other_lo} < (ROW_BITS + 1)'(MAX_MB) &&
      processed[slot_q][link_q.other_lo];
  assign other2_done = {1'b0, link_q.other_hi} < (ROW_BITS + 1)'(MAX_MB) &&
      processed[slot_q][link_q.other_hi];

  kl_layer_index #(
      .Cfg         (Cfg),
      .StageShorten(1'b1)
  ) u_index (
      .clk     (clk),
      .col     (link_q.col),
      .pass    (pass_index_q),
      .shift   (link_q.shift),
      .z       (z_q),
      .q       (q_q),
      .k       (cfg.k),
      .info    (cfg.info),
      .rotation(rotation),
      .addr    (addr),
      .shorten (shorten)
  );

  always_ff @(posedge clk) begin
    if (at[AtIndex]) begin
      rotation_q <= rotation;
      addr_q     <= addr;
      uniform_q  <= !other_done;
      uniform2_q <= !other2_done;
      second_q   <= link_q.three;
      half_q     <= kl_other_lo_half(link_q.half);
      half2_q    <= kl_other_hi_half(link_q.half);
      ctx_q      <= cfg.ctx;
      costs_q    <= cfg.costs;
      offset_q   <= cfg.offset;
      other_q    <= link_q.other_lo;
      other2_q   <= link_q.other_hi;
    end
    if (at[AtShorten]) shorten_q <= shorten;
  end

  // intrinsic reads
  // We read nothing for a pass dropped at a frame's end, because its slot may already
  // hold the next job's code.
  assign llr_en = (at[AtLlrRead] || at[AtHighRead] && costs_q) && live[tag_q];
  assign llr_high = at[AtHighRead];
  assign llr_costs = costs_q;
  assign llr_ctx = ctx_q;
  assign llr_addr = addr_q;

  for (genvar bank = 0; bank < LANES; bank++) begin : g_llr_word
    assign llr_words[bank] = llr_data[bank][LLR_WORD_BITS-1:0];
  end

  kl_layer_rot #(
      .Cfg    (Cfg),
      .Width  (LLR_WORD_BITS),
      .ToBanks(1'b0)
  ) u_llr_rot (
      .rotation(rotation_q),
      .in      (llr_words),
      .out     (llr_lanes)
  );

  always_ff @(posedge clk) begin
    if (at[AtLlrData]) begin
      intr_llr   <= llr_lanes;
      intr_costs <= costs_q;
    end
  end

  // symbol costs, four a lane a beat
  // A word's first slice goes straight from the RAM to the lanes and the other seven
  // shift out of a holding register, because the decision path's reads of the same
  // context change the RAM output in between.
  assign cost_load = costs_q && (at[AtLlrData] || at[AtHighData]);

  always_ff @(posedge clk) begin
    if (at[AtLlrRead]) cost_rotation_q <= rotation_q;
  end

  for (genvar bank = 0; bank < LANES; bank++) begin : g_hold
    assign slices[bank] = cost_load ? llr_data[bank][SLICE_BITS-1:0] : hold_q[bank][SLICE_BITS-1:0];

    always_ff @(posedge clk) begin
      hold_q[bank] <= cost_load ? llr_data[bank][CTX_WORD_BITS-1:SLICE_BITS] :
          hold_q[bank] >> SLICE_BITS;
    end
  end

  kl_layer_rot #(
      .Cfg    (Cfg),
      .Width  (SLICE_BITS),
      .ToBanks(1'b0)
  ) u_cost_rot (
      .rotation(cost_rotation_q),
      .in      (slices),
      .out     (cost_lanes)
  );

  always_ff @(posedge clk) begin
    intr_cost <= cost_lanes;
  end

  assign intr_ctl = ctl_q[CtlDelay-1];

  // other edges' messages
  // A weight-2 column reads one half, a weight-3 column two halves at the same word.
  assign msg_en    = at[AtMsgRead] && live[tag_q];
  assign msg_en2   = msg_en && second_q;
  assign msg_slot  = slot_q;
  assign msg_half  = half_q;
  assign msg_half2 = half2_q;
  assign msg_addr  = addr_q;

  kl_layer_rot #(
      .Cfg    (Cfg),
      .Width  (MSG_BITS),
      .ToBanks(1'b0)
  ) u_msg_rot (
      .rotation(rotation_q),
      .in      (msg_data),
      .out     (msg_lanes)
  );

  kl_layer_rot #(
      .Cfg    (Cfg),
      .Width  (MSG_BITS),
      .ToBanks(1'b0)
  ) u_msg2_rot (
      .rotation(rotation_q),
      .in      (msg_data2),
      .out     (msg2_lanes)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_read_q  <= 1'b0;
      msg_read2_q <= 1'b0;
    end else begin
      msg_read_q  <= msg_en;
      msg_read2_q <= msg_en2;
    end
  end

  // A killed pass skips the read and the RAM still shows an older word, which may never
  // have been written. We pass it on as uniform so that the VNU never sees it. A weight-2
  // column reads no second message, so its second one is always uniform.
  always_ff @(posedge clk) begin
    if (at[AtMsgData]) begin
      vnu_other    <= msg_lanes;
      vnu_uniform  <= {LANES{uniform_q || !msg_read_q}};
      vnu_other2   <= msg2_lanes;
      vnu_uniform2 <= {LANES{uniform2_q || !msg_read2_q}};
      vnu_shorten <= shorten_q;
      vnu_offset  <= offset_q;
    end
  end

  // coefficient and offset for the permutation and the CNP
  always_ff @(posedge clk) begin
    if (at[AtCoefHold]) begin
      coef_hold_q   <= link_q.coef;
      offset_hold_q <= offset_q;
    end
    if (at[AtCoef]) mul_coef <= coef_hold_q;
    if (at[AtOffset]) cnp_offset <= offset_hold_q;
  end

  assign chk_read   = msg_en && !uniform_q;
  assign chk_read2  = msg_en2 && !uniform2_q;
  assign chk_slot   = slot_q;
  assign chk_layer  = other_q;
  assign chk_layer2 = other2_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !active_q || (
      beat_q == BEAT_BITS'(MSG_LEN - 1) && edge_q == pass_q.dc - 1'b1))
  else $error("kl_layer_front: pass issued while the previous one still runs");

  assert property (@(posedge clk) disable iff (!rst_n) issue |-> issue_pass.dc >= RW_BITS'(KL_CFG.min_row_weight))
  else $error("kl_layer_front: row weight %0d below the minimum", issue_pass.dc);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
