// Code table: the per-code dimension and rate-matching registers, the base-entry RAM with
// its read arbiter, and the commit and invalidate controls. Each RAM word holds an entry and
// the link that the commit works out for it. The read port is shared by the decoder, the
// encoder, the commit walks and register reads, in that priority, and answers every granted
// request on the next cycle. After reset we clear the RAM once so that CODE_ENTRY reads 0,
// and hold every entry access until that is done.
module kl_regs_code
  import kl_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    localparam int unsigned AddrBits = Cfg.axil_addr_bits
) (
    input logic clk,
    input logic rst_n,

    input  logic                wr_req,
    input  logic [AddrBits-1:2] wr_addr,
    input  logic [        31:0] wr_data,
    input  logic [        31:0] wr_mask,
    output logic                wr_ack,
    input  logic                rd_req,
    input  logic [AddrBits-1:2] rd_addr,
    output logic                rd_ack,
    output logic [        31:0] rd_data,

    input logic [CODES-1:0] in_use,
    output logic [CODES-1:0] code_valid,
    output kl_code_table_t codes,

    input  kl_entry_req_t dec_entry_req,
    input  logic          dec_entry_req_valid,
    output logic          dec_entry_req_ready,
    output kl_entry_rsp_t dec_entry_rsp,
    output logic          dec_entry_rsp_valid,
    input  kl_entry_req_t enc_entry_req,
    input  logic          enc_entry_req_valid,
    output logic          enc_entry_req_ready,
    output kl_entry_rsp_t enc_entry_rsp,
    output logic          enc_entry_rsp_valid
);

  localparam int unsigned Words = CODES * MAX_ENTRIES;
  localparam int unsigned WordBits = $clog2(Words);
  localparam int unsigned EntryWidth = $bits(kl_entry_rsp_t);
  localparam int unsigned ZBits = $clog2(MAX_Z + 1);
  localparam int unsigned K0Bits = BUF_BITS;
  localparam int unsigned LenBits = BUF_BITS + 1;
  localparam logic [3:0] ReasonBusy = 4'd10;

  // register offsets inside the code window
  localparam logic [AddrBits-1:0] AddrSel = 'h040;
  localparam logic [AddrBits-1:0] AddrDim = 'h044;
  localparam logic [AddrBits-1:0] AddrRm = 'h048;
  localparam logic [AddrBits-1:0] AddrK001 = 'h04C;
  localparam logic [AddrBits-1:0] AddrK023 = 'h050;
  localparam logic [AddrBits-1:0] AddrCtrl = 'h054;
  localparam logic [AddrBits-1:0] AddrStatus = 'h058;
  localparam logic [AddrBits-1:0] AddrCount = 'h05C;
  localparam logic [AddrBits-1:0] AddrCnp = 'h060;
  localparam logic [AddrBits-1:0] AddrAlign = 'h064;
  localparam logic [AddrBits-1:0] AddrEntry = 'h100;
  localparam logic [AddrBits-1:0] AddrEntryHigh = 'h300;

  // Entries 0 to 47 keep their release-1.0 window and the rest sit above the ring registers.
  localparam int unsigned LowEntries = 48;
  localparam int unsigned HighEntries = MAX_ENTRIES - LowEntries;

  localparam logic [31:0] DimMask = 32'h000F_1F7F;
  localparam logic [31:0] RmMask = 32'h01FF_01FF;
  localparam logic [31:0] K0Mask = 32'h0FFF_0FFF;
  localparam logic [31:0] CountMask = 32'h0000_007F;
  localparam logic [31:0] CnpMask = 32'h00FF_0101;
  localparam logic [31:0] EntryMask = 32'h3F3F_1F0F;

  localparam int unsigned CtrlCommit = 0;
  localparam int unsigned CtrlInvalidate = 1;

  typedef enum logic [1:0] {
    ENTRY_IDLE,
    ENTRY_READ,
    ENTRY_MODIFY
  } entry_op_e;

  typedef enum logic [1:0] {
    PORT_DEC,
    PORT_ENC,
    PORT_COMMIT,
    PORT_REGS
  } port_e;

  // per-code registers
  logic [CODE_BITS-1:0] sel_q;
  logic [CODES-1:0][31:0] dim_q;
  logic [CODES-1:0][31:0] rm_q;
  logic [CODES-1:0][31:0] k0_01_q;
  logic [CODES-1:0][31:0] k0_23_q;
  logic [CODES-1:0][31:0] count_q;
  logic [CODES-1:0][31:0] cnp_q;
  logic [CODES-1:0][3:0] reason_q;
  logic [CODES-1:0] valid_q;
  logic [CODES-1:0][MAX_MB-1:0][RW_BITS-1:0] row_weight_q;
  logic [CODES-1:0][MAX_MB-1:0][GF_BITS-1:0] weight_q;
  logic [CODES-1:0][GF_BITS-1:0] closing_q;
  logic [CODES-1:0][LenBits-1:0] buf_len_q;
  logic [CODES-1:0][3:0] k0_aligned_q;
  logic [CODES-1:0][3:0][SYM_IDX_BITS-1:0] k0_sym_q;
  logic [CODES-1:0][3:0] aligned;
  logic [CODES-1:0][ENTRY_BITS:0] entries_q;
  logic [CODES-1:0] busy;
  logic [CODES-1:0] locked;

  // selected-code view, one cycle behind the registers
  logic [31:0] view_dim_q;
  logic [31:0] view_rm_q;
  logic [31:0] view_k0_01_q;
  logic [31:0] view_k0_23_q;
  logic [31:0] view_count_q;
  logic [31:0] view_cnp_q;
  logic [31:0] view_status_q;
  logic [31:0] view_align_q;
  logic [31:0] group_word;
  logic group_ack_q;
  logic [31:0] group_data_q;

  // write decode
  logic wr_entry;
  logic wr_entry_high;
  logic wr_entry_legal;
  logic [ENTRY_BITS-1:0] wr_index;
  logic [31:0] wr_value;
  logic wr_locked;
  logic commit_start;
  logic commit_refuse;
  logic invalidate;
  logic own_commit;
  logic plain_ack_q;

  // entry RAM and its users
  entry_op_e entry_op_q;
  logic [WordBits-1:0] entry_word_q;
  logic [31:0] entry_wr_data_q;
  logic [31:0] entry_wr_mask_q;
  logic entry_rsp_q;
  logic entry_read_ack;
  logic entry_modify_ack;
  logic rd_entry;
  logic rd_entry_high;
  logic rd_entry_legal;
  logic [ENTRY_BITS-1:0] rd_index;
  logic empty_ack_q;

  logic clearing_q;
  logic [WordBits-1:0] clear_word_q;

  logic ram_rd_en;
  logic [WordBits-1:0] ram_rd_addr;
  logic [EntryWidth-1:0] ram_rd_data;
  logic ram_wr_en;
  logic [WordBits-1:0] ram_wr_addr;
  logic [EntryWidth-1:0] ram_wr_data;
  kl_entry_rsp_t ram_rsp;
  kl_entry_t ram_entry;
  logic [31:0] ram_word;
  logic [31:0] modified_word;
  logic unused_modified;
  kl_entry_t modified_entry;

  logic regs_req_valid;
  logic commit_req_valid;
  logic commit_req_ready;
  logic [ENTRY_BITS-1:0] commit_req_index;
  logic [CODE_BITS-1:0] grant_code;
  logic [ENTRY_BITS-1:0] grant_index;
  logic grant_valid;
  port_e grant_port;
  logic [3:0] rsp_port_q;

  // commit walk
  logic [CODE_BITS-1:0] commit_code_q;
  logic commit_busy;
  logic commit_done;
  logic [3:0] commit_reason;
  logic [ENTRY_BITS:0] commit_entries;
  logic link_wr_next;
  logic link_wr_valid;
  logic [ENTRY_BITS-1:0] link_wr_index;
  kl_entry_rsp_t link_wr_data;
  logic [MAX_MB-1:0][RW_BITS-1:0] commit_row_weight;
  logic [MAX_MB-1:0][GF_BITS-1:0] commit_weight;
  kl_sym_t commit_closing;
  logic [LenBits-1:0] commit_buf_len;
  logic [3:0] commit_k0_aligned;
  logic [3:0][SYM_IDX_BITS-1:0] commit_k0_sym;
  logic [3:0][K0Bits-1:0] sel_k0;

  // locks: valid codes and codes still in use after INVALIDATE are read-only
  always_comb begin
    for (int unsigned code = 0; code < CODES; code++) begin
      busy[code] = (commit_busy && commit_code_q == CODE_BITS'(code)) ||
          (!valid_q[code] && in_use[code]);
      locked[code] = valid_q[code] || busy[code];
    end
  end

  // write decode
  assign wr_entry_high = wr_addr[AddrBits-1:8] == AddrEntryHigh[AddrBits-1:8];
  assign wr_entry = wr_addr[AddrBits-1:8] == AddrEntry[AddrBits-1:8] || wr_entry_high;
  assign wr_index = wr_entry_high ? ENTRY_BITS'(LowEntries) + ENTRY_BITS'(wr_addr[7:2]) :
      ENTRY_BITS'(wr_addr[7:2]);
  assign wr_entry_legal = wr_entry &&
      wr_addr[7:2] < (wr_entry_high ? 6'(HighEntries) : 6'(LowEntries));
  assign wr_locked = locked[sel_q];
  // INVALIDATE is dropped while the selected code is being committed, because the commit
  // decides VALID.
  assign own_commit = commit_busy && commit_code_q == sel_q;
  assign invalidate = wr_req && wr_addr[AddrBits-1:2] == AddrCtrl[AddrBits-1:2] && wr_mask[0] &&
      wr_data[CtrlInvalidate] && !own_commit;
  assign commit_refuse = wr_req && wr_addr[AddrBits-1:2] == AddrCtrl[AddrBits-1:2] && wr_mask[0] &&
      !wr_data[CtrlInvalidate] && wr_data[CtrlCommit] && (wr_locked || commit_busy);
  assign commit_start = wr_req && wr_addr[AddrBits-1:2] == AddrCtrl[AddrBits-1:2] && wr_mask[0] &&
      !wr_data[CtrlInvalidate] && wr_data[CtrlCommit] && !wr_locked && !commit_busy;

  always_comb begin
    unique case (wr_addr[AddrBits-1:2])
      AddrDim[AddrBits-1:2]: wr_value = ((dim_q[sel_q] & ~wr_mask) | (wr_data & wr_mask)) & DimMask;
      AddrRm[AddrBits-1:2]: wr_value = ((rm_q[sel_q] & ~wr_mask) | (wr_data & wr_mask)) & RmMask;
      AddrK001[AddrBits-1:2]:
      wr_value = ((k0_01_q[sel_q] & ~wr_mask) | (wr_data & wr_mask)) & K0Mask;
      AddrCount[AddrBits-1:2]:
      wr_value = ((count_q[sel_q] & ~wr_mask) | (wr_data & wr_mask)) & CountMask;
      AddrCnp[AddrBits-1:2]: wr_value = ((cnp_q[sel_q] & ~wr_mask) | (wr_data & wr_mask)) & CnpMask;
      default: wr_value = ((k0_23_q[sel_q] & ~wr_mask) | (wr_data & wr_mask)) & K0Mask;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_q <= '0;
      dim_q <= '0;
      rm_q <= '0;
      k0_01_q <= '0;
      k0_23_q <= '0;
      count_q <= '0;
      cnp_q <= '0;
      reason_q <= '0;
      valid_q <= '0;
      commit_code_q <= '0;
      plain_ack_q <= 1'b0;
    end else begin
      plain_ack_q <= wr_req && !(wr_entry_legal && !wr_locked);

      if (wr_req && wr_addr[AddrBits-1:2] == AddrSel[AddrBits-1:2]) begin
        sel_q <= CODE_BITS'((wr_data & wr_mask) | ({28'b0, sel_q} & ~wr_mask));
      end
      if (wr_req && !wr_locked) begin
        unique case (wr_addr[AddrBits-1:2])
          AddrDim[AddrBits-1:2]: dim_q[sel_q] <= wr_value;
          AddrRm[AddrBits-1:2]: rm_q[sel_q] <= wr_value;
          AddrK001[AddrBits-1:2]: k0_01_q[sel_q] <= wr_value;
          AddrK023[AddrBits-1:2]: k0_23_q[sel_q] <= wr_value;
          AddrCount[AddrBits-1:2]: count_q[sel_q] <= wr_value;
          AddrCnp[AddrBits-1:2]: cnp_q[sel_q] <= wr_value;
          default: ;
        endcase
      end

      // commit and invalidate, INVALIDATE wins when both bits are written
      if (invalidate) begin
        valid_q[sel_q] <= 1'b0;
      end
      if (commit_refuse) begin
        reason_q[sel_q] <= ReasonBusy;
      end
      if (commit_start) begin
        commit_code_q <= sel_q;
      end
      if (commit_done) begin
        reason_q[commit_code_q] <= commit_reason;
        valid_q[commit_code_q]  <= commit_reason == '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (commit_done && commit_reason == '0) begin
      row_weight_q[commit_code_q] <= commit_row_weight;
      weight_q[commit_code_q] <= commit_weight;
      closing_q[commit_code_q] <= commit_closing;
      buf_len_q[commit_code_q] <= commit_buf_len;
      entries_q[commit_code_q] <= commit_entries;
      k0_aligned_q[commit_code_q] <= commit_k0_aligned;
      k0_sym_q[commit_code_q] <= commit_k0_sym;
    end
  end

  // ALIGNED reads 0 while the code is not valid
  always_comb begin
    for (int unsigned code = 0; code < CODES; code++) begin
      aligned[code] = valid_q[code] ? k0_aligned_q[code] : '0;
    end
  end

  // code table bus
  always_comb begin
    for (int unsigned code = 0; code < CODES; code++) begin
      codes[code].valid = valid_q[code];
      codes[code].z = ZBits'(dim_q[code][6:0]);
      codes[code].nb = (COL_BITS + 1)'(dim_q[code][12:8]);
      codes[code].mb = (ROW_BITS + 1)'(dim_q[code][19:16]);
      codes[code].entries = entries_q[code];
      codes[code].punct = SYM_IDX_BITS'(rm_q[code][8:0]);
      codes[code].shorten = SYM_IDX_BITS'(rm_q[code][24:16]);
      codes[code].k0[0] = K0Bits'(k0_01_q[code][11:0]);
      codes[code].k0[1] = K0Bits'(k0_01_q[code][27:16]);
      codes[code].k0[2] = K0Bits'(k0_23_q[code][11:0]);
      codes[code].k0[3] = K0Bits'(k0_23_q[code][27:16]);
      codes[code].buf_len = buf_len_q[code];
      codes[code].row_weight = row_weight_q[code];
      codes[code].weight = weight_q[code];
      codes[code].closing = closing_q[code];
      codes[code].cnp_kind = kl_cnp_kind_t'(cnp_q[code][0]);
      codes[code].offset_en = cnp_q[code][8];
      codes[code].offset = cnp_q[code][23:16];
      codes[code].k0_aligned = aligned[code];
      codes[code].k0_sym = k0_sym_q[code];
    end
  end

  assign code_valid = valid_q;

  // register reads of the code window
  always_ff @(posedge clk) begin
    view_dim_q <= dim_q[sel_q];
    view_rm_q <= rm_q[sel_q];
    view_k0_01_q <= k0_01_q[sel_q];
    view_k0_23_q <= k0_23_q[sel_q];
    view_count_q <= count_q[sel_q];
    view_cnp_q <= cnp_q[sel_q];
    view_status_q <= {24'b0, reason_q[sel_q], 2'b0, busy[sel_q], valid_q[sel_q]};
    view_align_q <= {28'b0, aligned[sel_q]};
  end

  always_comb begin
    unique case (rd_addr[AddrBits-1:2])
      AddrSel[AddrBits-1:2]: group_word = {28'b0, sel_q};
      AddrDim[AddrBits-1:2]: group_word = view_dim_q;
      AddrRm[AddrBits-1:2]: group_word = view_rm_q;
      AddrK001[AddrBits-1:2]: group_word = view_k0_01_q;
      AddrK023[AddrBits-1:2]: group_word = view_k0_23_q;
      AddrStatus[AddrBits-1:2]: group_word = view_status_q;
      AddrCount[AddrBits-1:2]: group_word = view_count_q;
      AddrCnp[AddrBits-1:2]: group_word = view_cnp_q;
      AddrAlign[AddrBits-1:2]: group_word = view_align_q;
      default: group_word = '0;
    endcase
  end

  assign rd_entry_high = rd_addr[AddrBits-1:8] == AddrEntryHigh[AddrBits-1:8];
  assign rd_entry = rd_addr[AddrBits-1:8] == AddrEntry[AddrBits-1:8] || rd_entry_high;
  assign rd_index = rd_entry_high ? ENTRY_BITS'(LowEntries) + ENTRY_BITS'(rd_addr[7:2]) :
      ENTRY_BITS'(rd_addr[7:2]);
  assign rd_entry_legal = rd_entry &&
      rd_addr[7:2] < (rd_entry_high ? 6'(HighEntries) : 6'(LowEntries));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_ack_q <= 1'b0;
      empty_ack_q <= 1'b0;
    end else begin
      group_ack_q <= rd_req && !rd_entry;
      empty_ack_q <= rd_req && rd_entry && !rd_entry_legal;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_req) begin
      group_data_q <= group_word;
    end
  end

  // entry accesses: reads, and writes as read-modify-write for the byte strobes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_op_q <= ENTRY_IDLE;
    end else begin
      unique case (entry_op_q)
        ENTRY_IDLE: begin
          if (rd_req && rd_entry_legal) begin
            entry_op_q <= ENTRY_READ;
          end else if (wr_req && wr_entry_legal && !wr_locked) begin
            entry_op_q <= ENTRY_MODIFY;
          end
        end
        ENTRY_READ: begin
          if (entry_read_ack) begin
            entry_op_q <= ENTRY_IDLE;
          end
        end
        ENTRY_MODIFY: begin
          if (entry_modify_ack) begin
            entry_op_q <= ENTRY_IDLE;
          end
        end
        default: entry_op_q <= ENTRY_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (rd_req) begin
      entry_word_q <= WordBits'(sel_q) * WordBits'(MAX_ENTRIES) + WordBits'(rd_index);
    end else if (wr_req) begin
      entry_word_q <= WordBits'(sel_q) * WordBits'(MAX_ENTRIES) + WordBits'(wr_index);
    end
    if (wr_req) begin
      entry_wr_data_q <= wr_data;
      entry_wr_mask_q <= wr_mask;
    end
  end

  assign regs_req_valid = entry_op_q != ENTRY_IDLE && !entry_rsp_q;
  assign entry_read_ack = entry_op_q == ENTRY_READ && entry_rsp_q;
  assign entry_modify_ack = entry_op_q == ENTRY_MODIFY && entry_rsp_q;

  assign entry_rsp_q = rsp_port_q[PORT_REGS];

  assign ram_rsp = kl_entry_rsp_t'(ram_rd_data);
  assign ram_entry = ram_rsp.entry;
  assign ram_word = {
    2'b0, ram_entry.coef, 2'b0, ram_entry.shift, 3'b0, ram_entry.col, 4'b0, ram_entry.row
  };
  assign modified_word = (ram_word & ~entry_wr_mask_q) | (entry_wr_data_q & entry_wr_mask_q);
  assign unused_modified = ^(modified_word & ~EntryMask);
  assign modified_entry = '{
          row: modified_word[3:0],
          col: modified_word[12:8],
          shift: modified_word[21:16],
          coef: modified_word[29:24]
      };

  // read arbiter, fixed priority
  assign commit_req_ready = !clearing_q && !dec_entry_req_valid && !enc_entry_req_valid;
  assign dec_entry_req_ready = !clearing_q;
  assign enc_entry_req_ready = !clearing_q && !dec_entry_req_valid;

  always_comb begin
    grant_valid = !clearing_q;
    grant_port  = PORT_REGS;
    grant_code  = sel_q;
    grant_index = '0;
    if (dec_entry_req_valid) begin
      grant_port  = PORT_DEC;
      grant_code  = dec_entry_req.code;
      grant_index = dec_entry_req.index;
    end else if (enc_entry_req_valid) begin
      grant_port  = PORT_ENC;
      grant_code  = enc_entry_req.code;
      grant_index = enc_entry_req.index;
    end else if (commit_req_valid) begin
      grant_port  = PORT_COMMIT;
      grant_code  = commit_code_q;
      grant_index = commit_req_index;
    end else if (!regs_req_valid || link_wr_next) begin
      // A register write's modify step would meet the commit's link write on the write port.
      grant_valid = 1'b0;
    end
  end

  assign ram_rd_en = grant_valid;
  assign ram_rd_addr = grant_port == PORT_REGS ? entry_word_q :
      WordBits'(grant_code) * WordBits'(MAX_ENTRIES) + WordBits'(grant_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_port_q <= '0;
    end else begin
      rsp_port_q <= '0;
      if (grant_valid) begin
        rsp_port_q[grant_port] <= 1'b1;
      end
    end
  end

  assign dec_entry_rsp_valid = rsp_port_q[PORT_DEC];
  assign enc_entry_rsp_valid = rsp_port_q[PORT_ENC];
  assign dec_entry_rsp = ram_rsp;
  assign enc_entry_rsp = ram_rsp;

  // RAM clear after reset, then read-modify-write of register writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing_q   <= 1'b1;
      clear_word_q <= '0;
    end else if (clearing_q) begin
      clear_word_q <= clear_word_q + 1'b1;
      if (clear_word_q == WordBits'(Words - 1)) begin
        clearing_q <= 1'b0;
      end
    end
  end

  // A register write clears the link of its entry, which only a commit sets.
  always_comb begin
    ram_wr_en   = clearing_q || entry_modify_ack || link_wr_valid;
    ram_wr_addr = entry_word_q;
    ram_wr_data = EntryWidth'({modified_entry, ($bits(kl_entry_link_t))'(0)});
    if (clearing_q) begin
      ram_wr_addr = clear_word_q;
      ram_wr_data = '0;
    end else if (link_wr_valid) begin
      ram_wr_addr = WordBits'(commit_code_q) * WordBits'(MAX_ENTRIES) + WordBits'(link_wr_index);
      ram_wr_data = EntryWidth'(link_wr_data);
    end
  end

  kl_ram_1r1w #(
      .Cfg  (Cfg),
      .Words(Words),
      .Width(EntryWidth)
  ) u_entries (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  // commit walk on the selected code
  assign sel_k0[0] = K0Bits'(k0_01_q[sel_q][11:0]);
  assign sel_k0[1] = K0Bits'(k0_01_q[sel_q][27:16]);
  assign sel_k0[2] = K0Bits'(k0_23_q[sel_q][11:0]);
  assign sel_k0[3] = K0Bits'(k0_23_q[sel_q][27:16]);

  kl_regs_commit #(
      .Cfg(Cfg)
  ) u_commit (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (commit_start),
      .z            (ZBits'(dim_q[sel_q][6:0])),
      .nb           ((COL_BITS + 1)'(dim_q[sel_q][12:8])),
      .mb           ((ROW_BITS + 1)'(dim_q[sel_q][19:16])),
      .count        (ENTRY_BITS'(count_q[sel_q][6:0])),
      .cnp_kind     (kl_cnp_kind_t'(cnp_q[sel_q][0])),
      .punct        (SYM_IDX_BITS'(rm_q[sel_q][8:0])),
      .shorten      (SYM_IDX_BITS'(rm_q[sel_q][24:16])),
      .k0           (sel_k0),
      .rd_req_valid (commit_req_valid),
      .rd_req_ready (commit_req_ready),
      .rd_req_index (commit_req_index),
      .rd_rsp_valid (rsp_port_q[PORT_COMMIT]),
      .rd_rsp_entry (ram_entry),
      .link_wr_next (link_wr_next),
      .link_wr_valid(link_wr_valid),
      .link_wr_index(link_wr_index),
      .link_wr_data (link_wr_data),
      .busy         (commit_busy),
      .done         (commit_done),
      .reason       (commit_reason),
      .entries      (commit_entries),
      .row_weight   (commit_row_weight),
      .weight       (commit_weight),
      .closing      (commit_closing),
      .buf_len      (commit_buf_len),
      .k0_aligned   (commit_k0_aligned),
      .k0_sym       (commit_k0_sym)
  );

  // acknowledges
  assign wr_ack  = plain_ack_q || entry_modify_ack;
  assign rd_ack  = group_ack_q || empty_ack_q || entry_read_ack;
  assign rd_data = entry_read_ack ? ram_word : group_ack_q ? group_data_q : '0;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_entry_req_valid && !dec_entry_req_ready |=>
      dec_entry_req_valid && $stable(
      dec_entry_req
  ))
  else $error("kl_regs_code: decoder entry request dropped before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      enc_entry_req_valid && !enc_entry_req_ready |=>
      enc_entry_req_valid && $stable(
      enc_entry_req
  ))
  else $error("kl_regs_code: encoder entry request dropped before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) dec_entry_req_valid |->
      dec_entry_req.index < ENTRY_BITS'(MAX_ENTRIES))
  else $error("kl_regs_code: decoder entry index out of range");

  assert property (@(posedge clk) disable iff (!rst_n) enc_entry_req_valid |->
      enc_entry_req.index < ENTRY_BITS'(MAX_ENTRIES))
  else $error("kl_regs_code: encoder entry index out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
      dec_entry_req_valid && dec_entry_req_ready |->
      valid_q[dec_entry_req.code] || busy[dec_entry_req.code])
  else $error("kl_regs_code: decoder reads a code that is neither valid nor in use");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rsp_port_q))
  else $error("kl_regs_code: two entry responses in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) !(link_wr_valid && entry_modify_ack))
  else $error("kl_regs_code: link write and register write on the entry RAM in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) link_wr_valid |-> locked[commit_code_q])
  else $error("kl_regs_code: link write to a code that registers can write");

  assert property (@(posedge clk) disable iff (!rst_n)
      commit_done |=> valid_q[commit_code_q] == (reason_q[commit_code_q] == '0))
  else $error("kl_regs_code: code validity differs from the result of its commit");

  assert property (@(posedge clk) disable iff (!rst_n) wr_req |-> entry_op_q == ENTRY_IDLE)
  else $error("kl_regs_code: register write while an entry access runs");

  assert property (@(posedge clk) disable iff (!rst_n) rd_req |-> entry_op_q == ENTRY_IDLE)
  else $error("kl_regs_code: register read while an entry access runs");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
