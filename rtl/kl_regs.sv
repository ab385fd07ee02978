// Register block. The AXI4-Lite front end runs one access at a time against the register
// file below, the code table and its entry RAM sit in kl_regs_code, and the interrupt logic
// in kl_regs_irq. A read takes two stages: the first picks a word inside each register group
// and the second picks the group, so a read sees the registers as they were in the cycle its
// request was issued. Reads of the histogram window in the upper half of the map are passed
// on to kl_hist, and the access stays open until its answer comes back.
module kl_regs
  import kl_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter type hist_rd_req_t = kl_hist_rd_req_t,
    parameter type hist_rd_rsp_t = kl_hist_rd_rsp_t,
    localparam int unsigned AddrBits = Cfg.axil_addr_bits,
    localparam int unsigned IndexBits = 15
) (
    input logic clk,
    input logic rst_n,

    input  logic [AddrBits-1:0] s_axil_awaddr,
    input  logic [         2:0] s_axil_awprot,
    input  logic                s_axil_awvalid,
    output logic                s_axil_awready,
    input  logic [        31:0] s_axil_wdata,
    input  logic [         3:0] s_axil_wstrb,
    input  logic                s_axil_wvalid,
    output logic                s_axil_wready,
    output logic [         1:0] s_axil_bresp,
    output logic                s_axil_bvalid,
    input  logic                s_axil_bready,
    input  logic [AddrBits-1:0] s_axil_araddr,
    input  logic [         2:0] s_axil_arprot,
    input  logic                s_axil_arvalid,
    output logic                s_axil_arready,
    output logic [        31:0] s_axil_rdata,
    output logic [         1:0] s_axil_rresp,
    output logic                s_axil_rvalid,
    input  logic                s_axil_rready,
    output logic                irq,

    output kl_code_table_t                  codes,
    input  kl_entry_req_t                   dec_entry_req,
    input  logic                            dec_entry_req_valid,
    output logic                            dec_entry_req_ready,
    output kl_entry_rsp_t                   dec_entry_rsp,
    output logic                            dec_entry_rsp_valid,
    input  kl_entry_req_t                   enc_entry_req,
    input  logic                            enc_entry_req_valid,
    output logic                            enc_entry_req_ready,
    output kl_entry_rsp_t                   enc_entry_rsp,
    output logic                            enc_entry_rsp_valid,
    input  logic           [HARQ_SLOTS-1:0] slot_valid,

    output kl_addr_t [    RINGS-1:0]                ring_base,
    output logic     [    RINGS-1:0][          3:0] ring_size,
    output logic     [    RINGS-1:0][IndexBits-1:0] ring_head,
    output logic     [    RINGS-1:0]                ring_enable,
    output logic     [    RINGS-1:0]                ring_reset,
    input  logic     [    RINGS-1:0][IndexBits-1:0] ring_tail,
    input  logic     [    RINGS-1:0]                ring_disable,
    output kl_addr_t                                cpl_base,
    output logic     [          3:0]                cpl_size,
    output logic     [IndexBits-1:0]                cpl_tail,
    output logic                                    cpl_enable,
    output logic                                    cpl_reset,
    input  logic     [IndexBits-1:0]                cpl_head,
    output logic     [ITER_BITS-1:0]                def_iter,
    output kl_cost_t                                cnp_offset,
    output logic     [    CODES-1:0]                code_valid,
    input  logic     [    CODES-1:0]                code_in_use,
    output logic                                    abort_valid,
    output logic     [ TAG_BITS-1:0]                abort_tag,
    output logic                                    flush_valid,
    output logic     [    RINGS-1:0]                flush_mask,
    output logic                                    slot_inv_valid,
    output logic     [SLOT_BITS-1:0]                slot_inv_slot,
    input  logic                                    cpl_written,
    input  logic                                    cpl_write_err,
    input  logic                                    desc_err,
    input  logic                                    idle,

    output kl_hist_ctrl_t             hist_ctrl,
    output logic                      hist_clear_valid,
    output logic          [CODES-1:0] hist_clear_mask,
    output hist_rd_req_t              hist_rd_req,
    output logic                      hist_rd_req_valid,
    input  logic                      hist_rd_req_ready,
    input  hist_rd_rsp_t              hist_rd_rsp,
    input  logic                      hist_rd_rsp_valid,
    input  logic                      hist_busy
);

  localparam int unsigned WordBits = AddrBits - 2;
  localparam int unsigned IrqSources = 3;
  localparam logic [31:0] IdValue = 32'h4B4C_0104;

  // word offsets
  localparam logic [WordBits-1:0] RegId = WordBits'('h000 >> 2);
  localparam logic [WordBits-1:0] RegStatus = WordBits'('h004 >> 2);
  localparam logic [WordBits-1:0] RegDefIter = WordBits'('h008 >> 2);
  localparam logic [WordBits-1:0] RegCnpOffset = WordBits'('h00C >> 2);
  localparam logic [WordBits-1:0] RegIrqStatus = WordBits'('h010 >> 2);
  localparam logic [WordBits-1:0] RegIrqEnable = WordBits'('h014 >> 2);
  localparam logic [WordBits-1:0] RegIrqCoalesce = WordBits'('h018 >> 2);
  localparam logic [WordBits-1:0] RegAbort = WordBits'('h01C >> 2);
  localparam logic [WordBits-1:0] RegFlush = WordBits'('h020 >> 2);
  localparam logic [WordBits-1:0] RegSlotInvalidate = WordBits'('h024 >> 2);
  localparam logic [WordBits-1:0] RegSlotValid = WordBits'('h028 >> 2);
  localparam logic [WordBits-1:0] RegCodeValid = WordBits'('h02C >> 2);
  localparam logic [WordBits-1:0] RegHistCtrl = WordBits'('h030 >> 2);
  localparam logic [WordBits-1:0] RegHistClear = WordBits'('h034 >> 2);

  localparam int unsigned RingBaseLo = 0;
  localparam int unsigned RingBaseHi = 1;
  localparam int unsigned RingSize = 2;
  localparam int unsigned RingHead = 3;
  localparam int unsigned RingTail = 4;
  localparam int unsigned RingCtrl = 5;

  typedef enum logic [2:0] {
    GROUP_GENERAL,
    GROUP_CODE,
    GROUP_RING,
    GROUP_CPL,
    GROUP_HIST,
    GROUP_NONE
  } group_e;

  // front end
  logic reg_wr_req;
  logic [AddrBits-1:2] reg_wr_addr;
  logic [31:0] reg_wr_data;
  logic [3:0] reg_wr_strb;
  logic reg_wr_ack;
  logic reg_rd_req;
  logic [AddrBits-1:2] reg_rd_addr;
  logic reg_rd_ack;
  logic [31:0] reg_rd_data;

  logic [31:0] wr_mask;
  logic [WordBits-1:0] wr_word;
  logic [WordBits-1:0] rd_word;
  group_e wr_group;
  group_e rd_group;
  logic [RING_BITS-1:0] wr_ring;
  logic [RING_BITS-1:0] rd_ring;
  logic [2:0] wr_ring_reg;
  logic [2:0] rd_ring_reg;

  // registers
  logic [ITER_BITS-1:0] def_iter_q;
  kl_cost_t cnp_offset_q;
  logic [IrqSources-1:0] irq_enable_q;
  logic [7:0] coalesce_count_q;
  logic [15:0] coalesce_timer_q;
  logic [RINGS-1:0][31:5] ring_base_lo_q;
  logic [RINGS-1:0][31:0] ring_base_hi_q;
  logic [RINGS-1:0][3:0] ring_size_q;
  logic [RINGS-1:0][IndexBits-1:0] ring_head_q;
  logic [RINGS-1:0] ring_enable_q;
  logic [31:4] cpl_base_lo_q;
  logic [31:0] cpl_base_hi_q;
  logic [3:0] cpl_size_q;
  logic [IndexBits-1:0] cpl_tail_q;
  logic cpl_enable_q;
  logic [IrqSources-1:0] irq_status;
  logic [31:0] def_iter_new;
  kl_hist_ctrl_t hist_ctrl_q;
  logic hist_read_clear_q;

  // write side
  logic own_wr;
  logic own_wr_ack_q;
  logic code_wr_req;
  logic code_wr_ack;

  // read side
  logic own_rd;
  logic own_rd_ack_q;
  group_e rd_group_q;
  logic [RING_BITS-1:0] rd_ring_q;
  logic [31:0] general_word;
  logic [RINGS-1:0][31:0] ring_word;
  logic [31:0] cpl_word;
  logic [31:0] general_q;
  logic [RINGS-1:0][31:0] ring_q;
  logic [31:0] cpl_q;
  logic code_rd_req;
  logic code_rd_ack;
  logic [31:0] code_rd_data;

  // histogram window
  logic hist_ctrl_wr;
  kl_hist_ctrl_t hist_ctrl_now;
  logic hist_read_clear_now;
  logic hist_rd;
  logic hist_wait_q;
  logic hist_ack_q;
  logic [31:0] hist_count_q;

  kl_regs_axil #(
      .Cfg(Cfg)
  ) u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .reg_wr_req    (reg_wr_req),
      .reg_wr_addr   (reg_wr_addr),
      .reg_wr_data   (reg_wr_data),
      .reg_wr_strb   (reg_wr_strb),
      .reg_wr_ack    (reg_wr_ack),
      .reg_rd_req    (reg_rd_req),
      .reg_rd_addr   (reg_rd_addr),
      .reg_rd_ack    (reg_rd_ack),
      .reg_rd_data   (reg_rd_data)
  );

  // address decode
  localparam logic [WordBits-1:0] EntryBase = WordBits'('h100 >> 2);
  localparam logic [WordBits-1:0] EntryHighBase = WordBits'('h300 >> 2);
  localparam logic [WordBits-1:0] RingBase = WordBits'('h200 >> 2);
  localparam logic [WordBits-1:0] CplBase = WordBits'('h280 >> 2);

  function automatic group_e group_of(logic [WordBits-1:3] block);
    if (block[WordBits-1:5] == '0) begin
      return block[4] ? GROUP_CODE : GROUP_GENERAL;
    end
    if (block[WordBits-1:6] == EntryBase[WordBits-1:6] ||
        block[WordBits-1:6] == EntryHighBase[WordBits-1:6]) begin
      return GROUP_CODE;
    end
    if (block[WordBits-1:5] == RingBase[WordBits-1:5]) begin
      return GROUP_RING;
    end
    if (block == CplBase[WordBits-1:3]) begin
      return GROUP_CPL;
    end
    return GROUP_NONE;
  endfunction

  assign wr_word = reg_wr_addr;
  assign rd_word = reg_rd_addr;
  assign wr_group = group_of(wr_word[WordBits-1:3]);
  assign rd_group = group_of(rd_word[WordBits-1:3]);
  assign wr_ring = wr_word[4:3];
  assign rd_ring = rd_word[4:3];
  assign wr_ring_reg = wr_word[2:0];
  assign rd_ring_reg = rd_word[2:0];

  for (genvar lane = 0; lane < 4; lane++) begin : g_mask
    assign wr_mask[8*lane+:8] = {8{reg_wr_strb[lane]}};
  end

  // writes
  assign code_wr_req = reg_wr_req && wr_group == GROUP_CODE;
  assign own_wr = reg_wr_req && wr_group != GROUP_CODE;
  assign def_iter_new = {27'b0, def_iter_q} & ~wr_mask | reg_wr_data & wr_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_wr_ack_q <= 1'b0;
      def_iter_q <= ITER_BITS'(DEF_ITER_DEFAULT);
      cnp_offset_q <= COST_BITS'(CNP_OFFSET_DEFAULT);
      irq_enable_q <= '0;
      coalesce_count_q <= 8'd1;
      coalesce_timer_q <= '0;
      ring_base_lo_q <= '0;
      ring_base_hi_q <= '0;
      ring_size_q <= {RINGS{4'd1}};
      ring_head_q <= '0;
      ring_enable_q <= '0;
      cpl_base_lo_q <= '0;
      cpl_base_hi_q <= '0;
      cpl_size_q <= 4'd1;
      cpl_tail_q <= '0;
      cpl_enable_q <= 1'b0;
      hist_ctrl_q <= '0;
      hist_read_clear_q <= 1'b0;
    end else begin
      own_wr_ack_q <= own_wr;
      hist_ctrl_q <= hist_ctrl_now;
      hist_read_clear_q <= hist_read_clear_now;

      if (own_wr && wr_group == GROUP_GENERAL) begin
        unique case (wr_word)
          RegDefIter: begin
            if (def_iter_new != '0 && def_iter_new <= 32'(Cfg.max_iter)) begin
              def_iter_q <= ITER_BITS'(def_iter_new);
            end
          end
          RegCnpOffset: begin
            cnp_offset_q <= cnp_offset_q & ~wr_mask[7:0] | reg_wr_data[7:0] & wr_mask[7:0];
          end
          RegIrqEnable: begin
            irq_enable_q <= irq_enable_q & ~wr_mask[2:0] | reg_wr_data[2:0] & wr_mask[2:0];
          end
          RegIrqCoalesce: begin
            coalesce_count_q <= coalesce_count_q & ~wr_mask[7:0] | reg_wr_data[7:0] & wr_mask[7:0];
            coalesce_timer_q <= coalesce_timer_q & ~wr_mask[31:16] |
                reg_wr_data[31:16] & wr_mask[31:16];
          end
          default: ;
        endcase
      end

      // rings, base and size only while disabled
      for (int unsigned ring = 0; ring < RINGS; ring++) begin
        if (own_wr && wr_group == GROUP_RING && wr_ring == RING_BITS'(ring)) begin
          unique case (wr_ring_reg)
            3'(RingBaseLo): begin
              if (!ring_enable_q[ring]) begin
                ring_base_lo_q[ring] <= ring_base_lo_q[ring] & ~wr_mask[31:5] |
                    reg_wr_data[31:5] & wr_mask[31:5];
              end
            end
            3'(RingBaseHi): begin
              if (!ring_enable_q[ring]) begin
                ring_base_hi_q[ring] <= ring_base_hi_q[ring] & ~wr_mask | reg_wr_data & wr_mask;
              end
            end
            3'(RingSize): begin
              if (!ring_enable_q[ring]) begin
                ring_size_q[ring] <= ring_size_q[ring] & ~wr_mask[3:0] |
                    reg_wr_data[3:0] & wr_mask[3:0];
                ring_head_q[ring] <= '0;
              end
            end
            3'(RingHead): begin
              ring_head_q[ring] <= ring_head_q[ring] & ~wr_mask[IndexBits-1:0] |
                  reg_wr_data[IndexBits-1:0] & wr_mask[IndexBits-1:0];
            end
            3'(RingCtrl): begin
              if (wr_mask[0]) begin
                ring_enable_q[ring] <= reg_wr_data[0];
              end
            end
            default: ;
          endcase
        end

        // a descriptor read error wins over a software enable in the same cycle
        if (ring_disable[ring]) begin
          ring_enable_q[ring] <= 1'b0;
        end
      end

      if (own_wr && wr_group == GROUP_CPL) begin
        unique case (wr_ring_reg)
          3'(RingBaseLo):
          cpl_base_lo_q <= cpl_base_lo_q & ~wr_mask[31:4] | reg_wr_data[31:4] & wr_mask[31:4];
          3'(RingBaseHi): cpl_base_hi_q <= cpl_base_hi_q & ~wr_mask | reg_wr_data & wr_mask;
          3'(RingSize): begin
            cpl_size_q <= cpl_size_q & ~wr_mask[3:0] | reg_wr_data[3:0] & wr_mask[3:0];
            cpl_tail_q <= '0;
          end
          3'(RingTail): begin
            cpl_tail_q <= cpl_tail_q & ~wr_mask[IndexBits-1:0] |
                reg_wr_data[IndexBits-1:0] & wr_mask[IndexBits-1:0];
          end
          3'(RingCtrl): begin
            if (wr_mask[0]) begin
              cpl_enable_q <= reg_wr_data[0];
            end
          end
          default: ;
        endcase
      end
    end
  end

  // command pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_valid <= 1'b0;
      flush_valid <= 1'b0;
      slot_inv_valid <= 1'b0;
      ring_reset <= '0;
      cpl_reset <= 1'b0;
    end else begin
      abort_valid <= own_wr && wr_group == GROUP_GENERAL && wr_word == RegAbort &&
          |reg_wr_strb[1:0];
      flush_valid <= own_wr && wr_group == GROUP_GENERAL && wr_word == RegFlush && reg_wr_strb[0];
      slot_inv_valid <= own_wr && wr_group == GROUP_GENERAL && wr_word == RegSlotInvalidate &&
          reg_wr_strb[0];
      for (int unsigned ring = 0; ring < RINGS; ring++) begin
        ring_reset[ring] <= own_wr && wr_group == GROUP_RING && wr_ring == RING_BITS'(ring) &&
            wr_ring_reg == 3'(RingSize) && !ring_enable_q[ring];
      end
      cpl_reset <= own_wr && wr_group == GROUP_CPL && wr_ring_reg == 3'(RingSize);
    end
  end

  always_ff @(posedge clk) begin
    abort_tag <= reg_wr_data[TAG_BITS-1:0] & wr_mask[TAG_BITS-1:0];
    flush_mask <= reg_wr_data[RINGS-1:0];
    slot_inv_slot <= reg_wr_data[SLOT_BITS-1:0];
  end

  // histogram control and clear
  // HIST_CTRL and HIST_CLEAR reach kl_hist in the cycle the write acts, not a cycle later,
  // because an event taken in that cycle must already see them.
  assign hist_ctrl_wr = own_wr && wr_group == GROUP_GENERAL && wr_word == RegHistCtrl &&
      reg_wr_strb[0];
  always_comb begin
    hist_ctrl_now = hist_ctrl_q;
    hist_read_clear_now = hist_read_clear_q;
    if (hist_ctrl_wr) begin
      hist_ctrl_now.enable = reg_wr_data[0];
      hist_ctrl_now.filter = reg_wr_data[2:1];
      hist_read_clear_now  = reg_wr_data[3];
    end
  end
  assign hist_ctrl = hist_ctrl_now;

  assign hist_clear_valid = own_wr && wr_group == GROUP_GENERAL && wr_word == RegHistClear &&
      |reg_wr_strb[1:0];
  assign hist_clear_mask = reg_wr_data[CODES-1:0] & wr_mask[CODES-1:0];

  // interrupts
  kl_regs_irq #(
      .Cfg(Cfg)
  ) u_irq (
      .clk          (clk),
      .rst_n        (rst_n),
      .cpl_written  (cpl_written),
      .cpl_write_err(cpl_write_err),
      .desc_err     (desc_err),
      .clear_valid  (own_wr && wr_group == GROUP_GENERAL && wr_word == RegIrqStatus),
      .clear_bits   (reg_wr_data[IrqSources-1:0] & wr_mask[IrqSources-1:0]),
      .enable       (irq_enable_q),
      .count_limit  (coalesce_count_q),
      .timer_limit  (coalesce_timer_q),
      .status       (irq_status),
      .irq          (irq)
  );

  // code table
  kl_regs_code #(
      .Cfg(Cfg)
  ) u_code (
      .clk                (clk),
      .rst_n              (rst_n),
      .wr_req             (code_wr_req),
      .wr_addr            (wr_word),
      .wr_data            (reg_wr_data),
      .wr_mask            (wr_mask),
      .wr_ack             (code_wr_ack),
      .rd_req             (code_rd_req),
      .rd_addr            (rd_word),
      .rd_ack             (code_rd_ack),
      .rd_data            (code_rd_data),
      .in_use             (code_in_use),
      .code_valid         (code_valid),
      .codes              (codes),
      .dec_entry_req      (dec_entry_req),
      .dec_entry_req_valid(dec_entry_req_valid),
      .dec_entry_req_ready(dec_entry_req_ready),
      .dec_entry_rsp      (dec_entry_rsp),
      .dec_entry_rsp_valid(dec_entry_rsp_valid),
      .enc_entry_req      (enc_entry_req),
      .enc_entry_req_valid(enc_entry_req_valid),
      .enc_entry_req_ready(enc_entry_req_ready),
      .enc_entry_rsp      (enc_entry_rsp),
      .enc_entry_rsp_valid(enc_entry_rsp_valid)
  );

  // reads, first stage
  assign code_rd_req = reg_rd_req && rd_group == GROUP_CODE;
  assign own_rd = reg_rd_req && rd_group != GROUP_CODE;
  assign hist_rd = reg_rd_req && rd_word[WordBits-1];

  always_comb begin
    unique case (rd_word[3:0])
      RegId[3:0]: general_word = IdValue;
      RegStatus[3:0]: general_word = {30'b0, hist_busy, idle};
      RegDefIter[3:0]: general_word = 32'(def_iter_q);
      RegCnpOffset[3:0]: general_word = 32'(cnp_offset_q);
      RegIrqStatus[3:0]: general_word = 32'(irq_status);
      RegIrqEnable[3:0]: general_word = 32'(irq_enable_q);
      RegIrqCoalesce[3:0]: general_word = {coalesce_timer_q, 8'b0, coalesce_count_q};
      RegSlotValid[3:0]: general_word = 32'(slot_valid);
      RegCodeValid[3:0]: general_word = 32'(code_valid);
      RegHistCtrl[3:0]:
      general_word = {28'b0, hist_read_clear_q, hist_ctrl_q.filter, hist_ctrl_q.enable};
      default: general_word = '0;
    endcase
  end

  always_comb begin
    for (int unsigned ring = 0; ring < RINGS; ring++) begin
      unique case (rd_ring_reg)
        3'(RingBaseLo): ring_word[ring] = {ring_base_lo_q[ring], 5'b0};
        3'(RingBaseHi): ring_word[ring] = ring_base_hi_q[ring];
        3'(RingSize): ring_word[ring] = 32'(ring_size_q[ring]);
        3'(RingHead): ring_word[ring] = 32'(ring_head_q[ring]);
        3'(RingTail): ring_word[ring] = 32'(ring_tail[ring]);
        3'(RingCtrl): ring_word[ring] = 32'(ring_enable_q[ring]);
        default: ring_word[ring] = '0;
      endcase
    end
  end

  always_comb begin
    unique case (rd_ring_reg)
      3'(RingBaseLo): cpl_word = {cpl_base_lo_q, 4'b0};
      3'(RingBaseHi): cpl_word = cpl_base_hi_q;
      3'(RingSize): cpl_word = 32'(cpl_size_q);
      3'(RingHead): cpl_word = 32'(cpl_head);
      3'(RingTail): cpl_word = 32'(cpl_tail_q);
      3'(RingCtrl): cpl_word = 32'(cpl_enable_q);
      default: cpl_word = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_rd_ack_q <= 1'b0;
      rd_group_q <= GROUP_NONE;
      rd_ring_q <= '0;
    end else begin
      own_rd_ack_q <= own_rd && !rd_word[WordBits-1];
      if (reg_rd_req) begin
        rd_group_q <= rd_word[WordBits-1] ? GROUP_HIST : rd_group;
        rd_ring_q  <= rd_ring;
      end
    end
  end

  // window reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_rd_req_valid <= 1'b0;
      hist_wait_q <= 1'b0;
      hist_ack_q <= 1'b0;
    end else begin
      if (hist_rd) begin
        hist_rd_req_valid <= 1'b1;
      end else if (hist_rd_req_ready) begin
        hist_rd_req_valid <= 1'b0;
      end
      if (hist_rd) begin
        hist_wait_q <= 1'b1;
      end else if (hist_rd_rsp_valid) begin
        hist_wait_q <= 1'b0;
      end
      hist_ack_q <= hist_rd_rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (hist_rd) begin
      hist_rd_req.code  <= rd_word[HIST_BIN_BITS+:CODE_BITS];
      hist_rd_req.bin   <= rd_word[HIST_BIN_BITS-1:0];
      // Accesses are served in the order they were accepted, so the READ_CLEAR seen here is
      // the one left by every write accepted before this read and by none accepted after.
      hist_rd_req.clear <= hist_read_clear_now;
    end
    if (hist_rd_rsp_valid) begin
      hist_count_q <= hist_rd_rsp.count;
    end
  end

  always_ff @(posedge clk) begin
    if (own_rd) begin
      general_q <= general_word;
      ring_q <= ring_word;
      cpl_q <= cpl_word;
    end
  end

  // reads, second stage
  always_comb begin
    unique case (rd_group_q)
      GROUP_GENERAL: reg_rd_data = general_q;
      GROUP_CODE: reg_rd_data = code_rd_data;
      GROUP_RING: reg_rd_data = ring_q[rd_ring_q];
      GROUP_CPL: reg_rd_data = cpl_q;
      GROUP_HIST: reg_rd_data = hist_count_q;
      default: reg_rd_data = '0;
    endcase
  end

  assign reg_rd_ack = own_rd_ack_q || code_rd_ack || hist_ack_q;
  assign reg_wr_ack = own_wr_ack_q || code_wr_ack;

  // outputs to the job queue
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring_out
    assign ring_base[ring] = {ring_base_hi_q[ring], ring_base_lo_q[ring], 5'b0};
  end
  assign ring_size = ring_size_q;
  assign ring_head = ring_head_q;
  assign ring_enable = ring_enable_q;
  assign cpl_base = {cpl_base_hi_q, cpl_base_lo_q, 4'b0};
  assign cpl_size = cpl_size_q;
  assign cpl_tail = cpl_tail_q;
  assign cpl_enable = cpl_enable_q;
  assign def_iter = def_iter_q;
  assign cnp_offset = cnp_offset_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {own_rd_ack_q, code_rd_ack, hist_ack_q}
  ))
  else $error("kl_regs: two read acknowledges in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) !(own_wr_ack_q && code_wr_ack))
  else $error("kl_regs: two write acknowledges in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      def_iter_q != '0 && def_iter_q <= ITER_BITS'(Cfg.max_iter))
  else $error("kl_regs: DEF_ITER out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
      ring_reset != '0 |-> (ring_reset & ring_enable_q) == '0)
  else $error("kl_regs: ring size changed while the ring is enabled");

  assert property (@(posedge clk) disable iff (!rst_n)
      hist_rd_req_valid && !hist_rd_req_ready |=> hist_rd_req_valid && $stable(
      hist_rd_req
  ))
  else $error("kl_regs: window read request dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) hist_rd_rsp_valid |-> hist_wait_q)
  else $error("kl_regs: window read answered while none is outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) hist_rd_req_valid |-> hist_wait_q)
  else $error("kl_regs: window read request without an open access");

  // a clear never overtakes a window read that was accepted before it
  assert property (@(posedge clk) disable iff (!rst_n) hist_clear_valid |-> !hist_wait_q)
  else $error("kl_regs: histogram clear while a window read is outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) hist_rd |-> !hist_wait_q)
  else $error("kl_regs: second window read while one is outstanding");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
