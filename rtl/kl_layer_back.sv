// Writeback of the decoder passes. Each edge leaving the CNP is divided by its
// coefficient, gathered into a whole message per lane and written to its half through
// the rotation. For the column's last edge in layer order the decision path then reads
// the intrinsics and the other one or two halves of the same VNs and writes the VNU's
// decisions. As in the front end, each edge's registers are keyed on its beat 0 and live
// for 16 cycles, and a cost slot reads both words of its VNs.
module kl_layer_back
  import kl_pkg::*;
  import kl_layer_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  kl_slot_cfg_t   [    DEC_SLOTS-1:0]             slot_cfg,
    input  logic           [    DEC_SLOTS-1:0][MAX_MB-1:0] processed,
    input  logic           [         TAGS-1:0]             live,
    output logic           [PASS_TAG_BITS-1:0]             lookup_tag,
    input  kl_pass_t                                       lookup_pass,
    output kl_dslot_t                                      ent_slot,
    output logic           [   ENTRY_BITS-1:0]             ent_index,
    input  kl_link_t                                       ent_link,
    input  kl_lane_ctl_t                                   cnp_ctl,
    input  kl_lane_pairs_t                                 cnp_pair,
    input  kl_found_t      [        LANES-1:0]             cnp_found,
    output kl_lane_ctl_t                                   div_ctl,
    output kl_lane_pairs_t                                 div_pair,
    output kl_found_t      [        LANES-1:0]             div_found,
    output kl_sym_t                                        div_coef,
    /* verilator lint_off UNUSEDSIGNAL */  // beats are counted here, the rest of the word is not needed
    input  kl_lane_ctl_t                                   quot_ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kl_lane_pairs_t                                 quot_pair,
    input  kl_found_t      [        LANES-1:0]             quot_found,
    output logic                                           wr_en,
    output kl_dslot_t                                      wr_slot,
    output kl_half_t                                       wr_half,
    output kl_bank_addr_t                                  wr_addr,
    output kl_msg_t        [        LANES-1:0]             wr_data,
    output logic                                           llr_en,
    output logic                                           llr_high,
    output logic                                           llr_costs,
    output logic           [     CTX_BITS-1:0]             llr_ctx,
    output kl_bank_addr_t                                  llr_addr,
    input  kl_ctx_word_t   [        LANES-1:0]             llr_data,
    output logic                                           msg_en,
    output logic                                           msg_en2,
    output kl_dslot_t                                      msg_slot,
    output kl_half_t                                       msg_half,
    output kl_half_t                                       msg_half2,
    output kl_bank_addr_t                                  msg_addr,
    input  kl_msg_t        [        LANES-1:0]             msg_data,
    input  kl_msg_t        [        LANES-1:0]             msg_data2,
    output kl_lane_ctl_t                                   intr_ctl,
    output kl_vn_llr_t     [        LANES-1:0]             intr_llr,
    output logic                                           intr_costs,
    output kl_lane_costs_t                                 intr_cost,
    output kl_msg_t        [        LANES-1:0]             vnu_new,
    output kl_msg_t        [        LANES-1:0]             vnu_other,
    output logic           [        LANES-1:0]             vnu_uniform,
    output kl_msg_t        [        LANES-1:0]             vnu_other2,
    output logic           [        LANES-1:0]             vnu_uniform2,
    output logic           [        LANES-1:0]             vnu_shorten,
    output kl_cost_t                                       vnu_offset,
    /* verilator lint_off UNUSEDSIGNAL */  // a decision is one beat, only valid and tag are used
    input  kl_lane_ctl_t                                   dec_ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kl_sym_t        [        LANES-1:0]             dec_sym,
    output logic                                           dec_wr_en,
    output kl_dslot_t                                      dec_wr_slot,
    output kl_bank_addr_t                                  dec_wr_addr,
    output kl_sym_t        [        LANES-1:0]             dec_wr_data,
    output logic                                           chk_read,
    output logic                                           chk_read2,
    output kl_dslot_t                                      chk_read_slot,
    output logic           [     ROW_BITS-1:0]             chk_read_layer,
    output logic           [     ROW_BITS-1:0]             chk_read_layer2,
    output kl_dslot_t                                      chk_write_slot,
    output logic           [     ROW_BITS-1:0]             chk_write_layer
);

  localparam int unsigned Events = OUT_DEC_WRITE_AT;
  localparam int unsigned AtPass = 1;
  localparam int unsigned AtEdge = 2;
  localparam int unsigned AtIndex = 3;
  localparam int unsigned AtShorten = AtIndex + 1;
  localparam int unsigned AtLlrRead = OUT_LLR_READ_AT;
  localparam int unsigned AtLlrData = AtLlrRead + 1;
  localparam int unsigned AtHighRead = AtLlrRead + HIGH_READ_GAP;
  localparam int unsigned AtHighData = AtHighRead + 1;
  localparam int unsigned AtMsgRead = OUT_MSG_READ_AT;
  localparam int unsigned AtMsgData = AtMsgRead + 1;
  localparam int unsigned AtWrite = OUT_MSG_WRITE_AT;
  localparam int unsigned AtDecHold = 32;
  localparam int unsigned LayerSlots = 1 << ROW_BITS;

  typedef struct packed {
    kl_link_t                 link;
    kl_dslot_t                slot;
    logic [ROW_BITS-1:0]      layer;
    logic [PASS_BITS-1:0]     pass;
    logic [PASS_TAG_BITS-1:0] tag;
    logic [RW_BITS-1:0]       edge_idx;
    logic [RW_BITS-1:0]       dc;
  } edge_t;

  typedef struct packed {
    logic [BEAT_BITS-1:0] rotation;
    kl_bank_addr_t        addr;
    logic [LANES-1:0]     shorten;
    logic                 uniform;
    logic                 uniform2;
    logic [CTX_BITS-1:0]  ctx;
    logic                 costs;
    kl_cost_t             offset;
  } place_t;

  kl_lane_ctl_t [2:0] ctl_q;
  kl_lane_pairs_t [2:0] pair_q;
  kl_found_t [2:0][LANES-1:0] found_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the oldest event is kept for a uniform shift
  logic [Events-1:0] event_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Events-1:0] at;

  /* verilator lint_off UNUSEDSIGNAL */  // the edge's weight comes with the CNP output
  kl_pass_t pass_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RW_BITS-1:0] pass_edge_q;
  logic [RW_BITS-1:0] pass_dc_q;
  edge_t edge_q;
  logic [Z_BITS-1:0] z_q;
  logic [Q_BITS-1:0] q_q;
  edge_t write_edge_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the decision write needs only part of the edge
  edge_t dec_edge_q;
  place_t dec_place_q;
  /* verilator lint_on UNUSEDSIGNAL */
  place_t place;
  logic [LayerSlots-1:0] processed_pad;
  place_t place_q;
  place_t write_place_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the writeback uses only some fields of the slot
  kl_slot_cfg_t cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  kl_pair_t [LANES-1:0][MSG_LEN-1:0] gather_q;
  kl_found_t [LANES-1:0] gather_found_q;
  kl_msg_t [LANES-1:0] new_q;
  logic msg_read_q;
  logic msg_read2_q;
  kl_vn_llr_t [LANES-1:0] llr_words;
  kl_vn_llr_t [LANES-1:0] llr_lanes;
  logic high_read;
  logic cost_load;
  logic [BEAT_BITS-1:0] cost_rotation_q;
  logic [LANES-1:0][HOLD_BITS-1:0] hold_q;
  logic [LANES-1:0][SLICE_BITS-1:0] slices;
  logic [LANES-1:0][SLICE_BITS-1:0] cost_lanes;
  kl_msg_t [LANES-1:0] msg_lanes;
  kl_msg_t [LANES-1:0] msg2_lanes;
  kl_sym_t [LANES-1:0] dec_banks;
  kl_lane_ctl_t dec_ctl_q;
  logic [BEAT_BITS-1:0] dec_beat_q;
  logic dec_run_q;

  // CNP output, three cycles of lookup ahead of the division
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_q   <= '0;
      event_q <= '0;
    end else begin
      ctl_q   <= {ctl_q[1:0], cnp_ctl};
      event_q <= {event_q[Events-2:0], cnp_ctl.valid && cnp_ctl.beat == '0};
    end
  end

  always_ff @(posedge clk) begin
    pair_q  <= {pair_q[1:0], cnp_pair};
    found_q <= {found_q[1:0], cnp_found};
  end

  assign at = {event_q[Events-2:0], cnp_ctl.valid && cnp_ctl.beat == '0};

  // pass and entry of the edge
  assign lookup_tag = ctl_q[0].tag;

  always_ff @(posedge clk) begin
    if (at[AtPass]) begin
      pass_q      <= lookup_pass;
      pass_edge_q <= ctl_q[0].edge_idx;
      pass_dc_q   <= ctl_q[0].dc;
    end
  end

  assign ent_slot  = pass_q.slot;
  assign ent_index = pass_q.base + ENTRY_BITS'(pass_edge_q);

  always_ff @(posedge clk) begin
    if (at[AtEdge]) begin
      edge_q.link     <= ent_link;
      edge_q.slot     <= pass_q.slot;
      edge_q.layer    <= pass_q.layer;
      edge_q.pass     <= pass_q.pass;
      edge_q.tag      <= pass_q.tag;
      edge_q.edge_idx <= pass_edge_q;
      edge_q.dc       <= pass_dc_q;
      z_q             <= slot_cfg[pass_q.slot].z;
      q_q             <= slot_cfg[pass_q.slot].q;
    end
  end

  assign div_ctl = ctl_q[2];
  assign div_pair = pair_q[2];
  assign div_found = found_q[2];
  assign div_coef = edge_q.link.coef;

  // bank words and lane flags
  // Z and Z/16 are taken with the edge, to keep the slot select off the bank word path
  assign cfg = slot_cfg[edge_q.slot];

  kl_layer_index #(
      .Cfg         (Cfg),
      .StageShorten(1'b1)
  ) u_index (
      .clk     (clk),
      .col     (edge_q.link.col),
      .pass    (edge_q.pass),
      .shift   (edge_q.link.shift),
      .z       (z_q),
      .q       (q_q),
      .k       (cfg.k),
      .info    (cfg.info),
      .rotation(place.rotation),
      .addr    (place.addr),
      .shorten (place.shorten)
  );

  // The layer flags are read through a copy padded with zeros to a power of two, so that
  // no index can pass its end. A link past the last block row then reads as uniform.
  assign processed_pad = LayerSlots'(processed[edge_q.slot]);
  assign place.uniform = !processed_pad[edge_q.link.other_lo];
  assign place.uniform2 = !edge_q.link.three || !processed_pad[edge_q.link.other_hi];
  assign place.ctx = cfg.ctx;
  assign place.costs = cfg.costs;
  assign place.offset = cfg.offset;

  always_ff @(posedge clk) begin
    if (at[AtIndex]) place_q <= place;
    if (at[AtShorten]) place_q.shorten <= place.shorten;
    if (at[AtLlrRead]) begin
      write_edge_q  <= edge_q;
      write_place_q <= place_q;
    end
    if (at[AtDecHold]) begin
      dec_edge_q  <= write_edge_q;
      dec_place_q <= write_place_q;
    end
  end

  // gather the 16 beats of each lane
  always_ff @(posedge clk) begin
    if (quot_ctl.valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        gather_q[lane][quot_ctl.beat] <= quot_pair[lane];
      end
      if (quot_ctl.beat == '0) gather_found_q <= quot_found;
    end
    if (quot_ctl.valid && quot_ctl.beat == BEAT_BITS'(MSG_LEN - 1)) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int beat = 0; beat < MSG_LEN - 1; beat++) begin
          new_q[lane].pair[beat] <= gather_q[lane][beat];
        end
        new_q[lane].pair[MSG_LEN-1] <= quot_pair[lane];
        new_q[lane].found <= gather_found_q[lane];
      end
    end
  end

  // message write
  kl_layer_rot #(
      .Cfg    (Cfg),
      .Width  (MSG_BITS),
      .ToBanks(1'b1)
  ) u_write_rot (
      .rotation(write_place_q.rotation),
      .in      (new_q),
      .out     (wr_data)
  );

  assign wr_en = at[AtWrite] && live[write_edge_q.tag];
  assign wr_slot = write_edge_q.slot;
  assign wr_half = write_edge_q.link.half;
  assign wr_addr = write_place_q.addr;

  // decision path reads
  // The second word of a cost slot is read after the edge's place moved on to the write
  // registers.
  assign high_read = at[AtHighRead] && write_place_q.costs;
  assign llr_en = (at[AtLlrRead] && edge_q.link.upper && live[edge_q.tag]) ||
      (high_read && write_edge_q.link.upper && live[write_edge_q.tag]);
  assign llr_high = at[AtHighRead];
  assign llr_costs = at[AtHighRead] ? write_place_q.costs : place_q.costs;
  assign llr_ctx = at[AtHighRead] ? write_place_q.ctx : place_q.ctx;
  assign llr_addr = at[AtHighRead] ? write_place_q.addr : place_q.addr;

  for (genvar bank = 0; bank < LANES; bank++) begin : g_llr_word
    assign llr_words[bank] = llr_data[bank][LLR_WORD_BITS-1:0];
  end

  kl_layer_rot #(
      .Cfg    (Cfg),
      .Width  (LLR_WORD_BITS),
      .ToBanks(1'b0)
  ) u_llr_rot (
      .rotation(place_q.rotation),
      .in      (llr_words),
      .out     (llr_lanes)
  );

  // symbol costs, four a lane a beat, as in the front end
  assign cost_load = write_place_q.costs && (at[AtLlrData] || at[AtHighData]);

  always_ff @(posedge clk) begin
    if (at[AtLlrRead]) cost_rotation_q <= place_q.rotation;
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

  assign msg_en    = at[AtMsgRead] && write_edge_q.link.upper && live[write_edge_q.tag];
  assign msg_en2   = msg_en && write_edge_q.link.three;
  assign msg_slot  = write_edge_q.slot;
  assign msg_half  = kl_other_lo_half(write_edge_q.link.half);
  assign msg_half2 = kl_other_hi_half(write_edge_q.link.half);
  assign msg_addr  = write_place_q.addr;

  kl_layer_rot #(
      .Cfg    (Cfg),
      .Width  (MSG_BITS),
      .ToBanks(1'b0)
  ) u_msg_rot (
      .rotation(write_place_q.rotation),
      .in      (msg_data),
      .out     (msg_lanes)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_run_q  <= 1'b0;
      dec_beat_q <= '0;
      dec_ctl_q  <= '0;
    end else begin
      if (at[AtLlrData]) begin
        dec_run_q          <= write_edge_q.link.upper;
        dec_beat_q         <= '0;
        dec_ctl_q.valid    <= write_edge_q.link.upper;
        dec_ctl_q.edge_idx <= write_edge_q.edge_idx;
        dec_ctl_q.dc       <= write_edge_q.dc;
        dec_ctl_q.tag      <= write_edge_q.tag;
      end else if (dec_run_q) begin
        dec_beat_q <= dec_beat_q + 1'b1;
        if (dec_beat_q == BEAT_BITS'(MSG_LEN - 1)) begin
          dec_run_q       <= 1'b0;
          dec_ctl_q.valid <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    intr_ctl      = dec_ctl_q;
    intr_ctl.beat = dec_beat_q;
  end

  kl_layer_rot #(
      .Cfg    (Cfg),
      .Width  (MSG_BITS),
      .ToBanks(1'b0)
  ) u_msg2_rot (
      .rotation(write_place_q.rotation),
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

  // A killed pass reads nothing, so its stale word goes on as uniform
  always_ff @(posedge clk) begin
    if (at[AtLlrData]) begin
      intr_llr   <= llr_lanes;
      intr_costs <= write_place_q.costs;
    end
    if (at[AtMsgData]) begin
      vnu_other    <= msg_lanes;
      vnu_uniform  <= {LANES{write_place_q.uniform || !msg_read_q}};
      vnu_other2   <= msg2_lanes;
      vnu_uniform2 <= {LANES{write_place_q.uniform2 || !msg_read2_q}};
      vnu_shorten <= write_place_q.shorten;
      vnu_offset  <= write_place_q.offset;
    end
  end

  assign vnu_new = new_q;

  // decision write
  kl_layer_rot #(
      .Cfg    (Cfg),
      .Width  (GF_BITS),
      .ToBanks(1'b1)
  ) u_dec_rot (
      .rotation(dec_place_q.rotation),
      .in      (dec_sym),
      .out     (dec_banks)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_wr_en <= 1'b0;
    end else begin
      dec_wr_en <= dec_ctl.valid && live[dec_edge_q.tag];
    end
  end

  always_ff @(posedge clk) begin
    dec_wr_data <= dec_banks;
    dec_wr_slot <= dec_edge_q.slot;
    dec_wr_addr <= dec_place_q.addr;
  end

  assign chk_read        = msg_en;
  assign chk_read2       = msg_en2;
  assign chk_read_slot   = write_edge_q.slot;
  assign chk_read_layer  = write_edge_q.link.other_lo;
  assign chk_read_layer2 = write_edge_q.link.other_hi;
  assign chk_write_slot  = write_edge_q.slot;
  assign chk_write_layer = write_edge_q.layer;

`ifndef SYNTHESIS
  function automatic bit well_formed(kl_msg_t message);
    if (message.pair[0].cost != '0) return 1'b0;
    if (message.found == '0 || message.found > FOUND_BITS'(MSG_LEN)) return 1'b0;
    for (int first = 0; first < MSG_LEN; first++) begin
      if (first > 0 && message.pair[first].cost < message.pair[first-1].cost) return 1'b0;
      for (int second = first + 1; second < MSG_LEN; second++) begin
        if (message.pair[first].sym == message.pair[second].sym) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit all_well_formed(kl_msg_t [LANES-1:0] messages);
    for (int lane = 0; lane < LANES; lane++) begin
      if (!well_formed(messages[lane])) return 1'b0;
    end
    return 1'b1;
  endfunction

  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> all_well_formed(new_q))
  else
    $error(
        "kl_layer_back: malformed message written to slot %0d layer %0d",
        wr_slot,
        write_edge_q.layer
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      at[AtPass] |-> lookup_pass.tag == ctl_q[0].tag)
  else $error("kl_layer_back: CNP output with unknown tag %0d", ctl_q[0].tag);

  assert property (@(posedge clk) disable iff (!rst_n)
      dec_ctl.valid |-> at[Events-1] && dec_ctl.tag == dec_edge_q.tag)
  else $error("kl_layer_back: decision off its time slot");

  assert property (@(posedge clk) disable iff (!rst_n)
      quot_ctl.valid && quot_ctl.beat == '0 |-> at[AtIndex+2])
  else $error("kl_layer_back: division output off its time slot");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
