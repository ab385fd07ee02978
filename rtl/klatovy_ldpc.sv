// Klatovy-LDPC top level. The register block and the job queue take descriptors from
// memory and dispatch them, decode jobs through rate matching into the decoder and out
// through the unload, encode jobs through the encoder and rate matching, and every unit
// reaches memory through the AXI4 manager. The histogram unit counts the decode outcomes
// of the job queue's records and is read through the register block. The reset is
// synchronized here and every unit runs on the synchronized copy, so no port moves until
// two cycles after rst_n rises.
module klatovy_ldpc
  import kl_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    localparam int unsigned LiteAddrBits = Cfg.axil_addr_bits,
    localparam int unsigned AddrBits = Cfg.axi_addr_bits,
    localparam int unsigned DataBits = Cfg.axi_data_bits,
    localparam int unsigned IdBits = Cfg.axi_id_bits
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */  // the reset checks at the end sample rst_n on the clock
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input  logic [LiteAddrBits-1:0] s_axil_awaddr,
    input  logic [             2:0] s_axil_awprot,
    input  logic                    s_axil_awvalid,
    output logic                    s_axil_awready,
    input  logic [            31:0] s_axil_wdata,
    input  logic [             3:0] s_axil_wstrb,
    input  logic                    s_axil_wvalid,
    output logic                    s_axil_wready,
    output logic [             1:0] s_axil_bresp,
    output logic                    s_axil_bvalid,
    input  logic                    s_axil_bready,
    input  logic [LiteAddrBits-1:0] s_axil_araddr,
    input  logic [             2:0] s_axil_arprot,
    input  logic                    s_axil_arvalid,
    output logic                    s_axil_arready,
    output logic [            31:0] s_axil_rdata,
    output logic [             1:0] s_axil_rresp,
    output logic                    s_axil_rvalid,
    input  logic                    s_axil_rready,

    output logic [    IdBits-1:0] m_axi_awid,
    output logic [  AddrBits-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  DataBits-1:0] m_axi_wdata,
    output logic [DataBits/8-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [    IdBits-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [    IdBits-1:0] m_axi_arid,
    output logic [  AddrBits-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [    IdBits-1:0] m_axi_rid,
    input  logic [  DataBits-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    output logic irq
);

  localparam int unsigned IndexBits = 15;

  logic rst_sync_n;

  // registers to job queue
  kl_code_table_t codes;
  kl_addr_t [RINGS-1:0] ring_base;
  logic [RINGS-1:0][3:0] ring_size;
  logic [RINGS-1:0][IndexBits-1:0] ring_head;
  logic [RINGS-1:0] ring_enable;
  logic [RINGS-1:0] ring_reset;
  logic [RINGS-1:0][IndexBits-1:0] ring_tail;
  logic [RINGS-1:0] ring_disable;
  kl_addr_t cpl_base;
  logic [3:0] cpl_size;
  logic [IndexBits-1:0] cpl_tail;
  logic cpl_enable;
  logic cpl_reset;
  logic [IndexBits-1:0] cpl_head;
  logic [ITER_BITS-1:0] def_iter;
  kl_cost_t cnp_offset;
  logic [CODES-1:0] code_valid;
  logic [CODES-1:0] code_in_use;
  logic abort_valid;
  logic [TAG_BITS-1:0] abort_tag;
  logic flush_valid;
  logic [RINGS-1:0] flush_mask;
  logic slot_inv_valid;
  logic [SLOT_BITS-1:0] slot_inv_slot;
  logic cpl_written;
  logic cpl_write_err;
  logic desc_err;
  logic idle;

  // histograms
  kl_hist_ctrl_t hist_ctrl;
  logic hist_clear_valid;
  logic [CODES-1:0] hist_clear_mask;
  kl_hist_rd_req_t hist_rd_req;
  logic hist_rd_req_valid;
  logic hist_rd_req_ready;
  kl_hist_rd_rsp_t hist_rd_rsp;
  logic hist_rd_rsp_valid;
  logic hist_busy;
  kl_hist_event_t hist_event;
  logic hist_event_valid;
  logic hist_event_ready;

  // code-table entry ports
  kl_entry_req_t dec_entry_req;
  logic dec_entry_req_valid;
  logic dec_entry_req_ready;
  kl_entry_rsp_t dec_entry_rsp;
  logic dec_entry_rsp_valid;
  kl_entry_req_t enc_entry_req;
  logic enc_entry_req_valid;
  logic enc_entry_req_ready;
  kl_entry_rsp_t enc_entry_rsp;
  logic enc_entry_rsp_valid;

  // DMA clients
  kl_dma_req_t [DMA_RD_CLIENTS-1:0] rd_req;
  logic [DMA_RD_CLIENTS-1:0] rd_req_valid;
  logic [DMA_RD_CLIENTS-1:0] rd_req_ready;
  kl_dma_rdata_t [DMA_RD_CLIENTS-1:0] rd_data;
  logic [DMA_RD_CLIENTS-1:0] rd_data_valid;
  logic [DMA_RD_CLIENTS-1:0] rd_data_ready;
  kl_dma_req_t [DMA_WR_CLIENTS-1:0] wr_req;
  logic [DMA_WR_CLIENTS-1:0] wr_req_valid;
  logic [DMA_WR_CLIENTS-1:0] wr_req_ready;
  kl_dma_wdata_t [DMA_WR_CLIENTS-1:0] wr_data;
  logic [DMA_WR_CLIENTS-1:0] wr_data_valid;
  logic [DMA_WR_CLIENTS-1:0] wr_data_ready;
  kl_dma_wrsp_t [DMA_WR_CLIENTS-1:0] wr_rsp;
  logic [DMA_WR_CLIENTS-1:0] wr_rsp_valid;
  logic [DMA_WR_CLIENTS-1:0] wr_rsp_ready;
  logic dma_busy;

  // job dispatch and results
  kl_load_req_t load_req;
  logic load_req_valid;
  logic load_req_ready;
  kl_load_rsp_t load_rsp;
  logic load_rsp_valid;
  logic load_rsp_ready;
  kl_slot_inv_t slot_inv;
  kl_abort_t load_abort;
  logic [HARQ_SLOTS-1:0] slot_valid;
  kl_dec_req_t dec_req;
  logic dec_req_valid;
  logic dec_req_ready;
  kl_abort_t dec_abort;
  kl_ctx_free_t ctx_free;
  kl_dec_rsp_t dec_rsp;
  logic dec_rsp_valid;
  logic dec_rsp_ready;
  kl_enc_req_t enc_req;
  logic enc_req_valid;
  logic enc_req_ready;
  kl_enc_rsp_t enc_rsp;
  logic enc_rsp_valid;
  logic enc_rsp_ready;

  // pipeline links
  kl_ctx_wr_t ctx_wr;
  logic ctx_wr_valid;
  kl_ctx_start_t ctx_start;
  kl_cost_wr_t cost_wr;
  logic cost_wr_valid;
  logic cost_wr_ready;
  logic cost_wr_idle;
  kl_unload_req_t unload_req;
  logic unload_req_valid;
  logic unload_req_ready;
  kl_sym_beat_t unload_data;
  logic unload_data_valid;
  logic unload_data_ready;
  kl_cw_hdr_t cw_hdr;
  logic cw_hdr_valid;
  logic cw_hdr_ready;
  kl_sym_beat_t cw_data;
  logic cw_data_valid;
  logic cw_data_ready;
  logic decoder_busy;
  logic ratematch_busy;
  logic unused_busy;

  assign unused_busy = decoder_busy ^ ratematch_busy;

  kl_sync_reset #(
      .Cfg(Cfg)
  ) u_reset (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  kl_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awprot      (s_axil_awprot),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arprot      (s_axil_arprot),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .irq                (irq),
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
      .enc_entry_rsp_valid(enc_entry_rsp_valid),
      .slot_valid         (slot_valid),
      .ring_base          (ring_base),
      .ring_size          (ring_size),
      .ring_head          (ring_head),
      .ring_enable        (ring_enable),
      .ring_reset         (ring_reset),
      .ring_tail          (ring_tail),
      .ring_disable       (ring_disable),
      .cpl_base           (cpl_base),
      .cpl_size           (cpl_size),
      .cpl_tail           (cpl_tail),
      .cpl_enable         (cpl_enable),
      .cpl_reset          (cpl_reset),
      .cpl_head           (cpl_head),
      .def_iter           (def_iter),
      .cnp_offset         (cnp_offset),
      .code_valid         (code_valid),
      .code_in_use        (code_in_use),
      .abort_valid        (abort_valid),
      .abort_tag          (abort_tag),
      .flush_valid        (flush_valid),
      .flush_mask         (flush_mask),
      .slot_inv_valid     (slot_inv_valid),
      .slot_inv_slot      (slot_inv_slot),
      .cpl_written        (cpl_written),
      .cpl_write_err      (cpl_write_err),
      .desc_err           (desc_err),
      .idle               (idle),
      .hist_ctrl          (hist_ctrl),
      .hist_clear_valid   (hist_clear_valid),
      .hist_clear_mask    (hist_clear_mask),
      .hist_rd_req        (hist_rd_req),
      .hist_rd_req_valid  (hist_rd_req_valid),
      .hist_rd_req_ready  (hist_rd_req_ready),
      .hist_rd_rsp        (hist_rd_rsp),
      .hist_rd_rsp_valid  (hist_rd_rsp_valid),
      .hist_busy          (hist_busy)
  );

  kl_jobq #(
      .Cfg(Cfg)
  ) u_jobq (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .ring_base         (ring_base),
      .ring_size         (ring_size),
      .ring_head         (ring_head),
      .ring_enable       (ring_enable),
      .ring_reset        (ring_reset),
      .ring_tail         (ring_tail),
      .ring_disable      (ring_disable),
      .cpl_base          (cpl_base),
      .cpl_size          (cpl_size),
      .cpl_tail          (cpl_tail),
      .cpl_enable        (cpl_enable),
      .cpl_reset         (cpl_reset),
      .cpl_head          (cpl_head),
      .def_iter          (def_iter),
      .cnp_offset        (cnp_offset),
      .code_valid        (code_valid),
      .codes             (codes),
      .code_in_use       (code_in_use),
      .abort_valid       (abort_valid),
      .abort_tag         (abort_tag),
      .flush_valid       (flush_valid),
      .flush_mask        (flush_mask),
      .slot_inv_valid    (slot_inv_valid),
      .slot_inv_slot     (slot_inv_slot),
      .cpl_written       (cpl_written),
      .cpl_write_err     (cpl_write_err),
      .desc_err          (desc_err),
      .idle              (idle),
      .desc_rd_req       (rd_req[DMA_RD_DESC]),
      .desc_rd_req_valid (rd_req_valid[DMA_RD_DESC]),
      .desc_rd_req_ready (rd_req_ready[DMA_RD_DESC]),
      .desc_rd_data      (rd_data[DMA_RD_DESC]),
      .desc_rd_data_valid(rd_data_valid[DMA_RD_DESC]),
      .desc_rd_data_ready(rd_data_ready[DMA_RD_DESC]),
      .cpl_wr_req        (wr_req[DMA_WR_CPL]),
      .cpl_wr_req_valid  (wr_req_valid[DMA_WR_CPL]),
      .cpl_wr_req_ready  (wr_req_ready[DMA_WR_CPL]),
      .cpl_wr_data       (wr_data[DMA_WR_CPL]),
      .cpl_wr_data_valid (wr_data_valid[DMA_WR_CPL]),
      .cpl_wr_data_ready (wr_data_ready[DMA_WR_CPL]),
      .cpl_wr_rsp        (wr_rsp[DMA_WR_CPL]),
      .cpl_wr_rsp_valid  (wr_rsp_valid[DMA_WR_CPL]),
      .cpl_wr_rsp_ready  (wr_rsp_ready[DMA_WR_CPL]),
      .dma_busy          (dma_busy),
      .load_req          (load_req),
      .load_req_valid    (load_req_valid),
      .load_req_ready    (load_req_ready),
      .load_rsp          (load_rsp),
      .load_rsp_valid    (load_rsp_valid),
      .load_rsp_ready    (load_rsp_ready),
      .slot_inv          (slot_inv),
      .load_abort        (load_abort),
      .dec_req           (dec_req),
      .dec_req_valid     (dec_req_valid),
      .dec_req_ready     (dec_req_ready),
      .dec_abort         (dec_abort),
      .ctx_free          (ctx_free),
      .dec_rsp           (dec_rsp),
      .dec_rsp_valid     (dec_rsp_valid),
      .dec_rsp_ready     (dec_rsp_ready),
      .enc_req           (enc_req),
      .enc_req_valid     (enc_req_valid),
      .enc_req_ready     (enc_req_ready),
      .enc_rsp           (enc_rsp),
      .enc_rsp_valid     (enc_rsp_valid),
      .enc_rsp_ready     (enc_rsp_ready),
      .hist_event        (hist_event),
      .hist_event_valid  (hist_event_valid),
      .hist_event_ready  (hist_event_ready)
  );

  kl_hist #(
      .Cfg(Cfg)
  ) u_hist (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .ctrl            (hist_ctrl),
      .hist_event      (hist_event),
      .hist_event_valid(hist_event_valid),
      .hist_event_ready(hist_event_ready),
      .clear_valid     (hist_clear_valid),
      .clear_mask      (hist_clear_mask),
      .rd_req          (hist_rd_req),
      .rd_req_valid    (hist_rd_req_valid),
      .rd_req_ready    (hist_rd_req_ready),
      .rd_rsp          (hist_rd_rsp),
      .rd_rsp_valid    (hist_rd_rsp_valid),
      .busy            (hist_busy)
  );

  kl_ratematch #(
      .Cfg(Cfg)
  ) u_ratematch (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .codes            (codes),
      .load_req         (load_req),
      .load_req_valid   (load_req_valid),
      .load_req_ready   (load_req_ready),
      .load_rsp         (load_rsp),
      .load_rsp_valid   (load_rsp_valid),
      .load_rsp_ready   (load_rsp_ready),
      .slot_inv         (slot_inv),
      .abort            (load_abort),
      .slot_valid       (slot_valid),
      .llr_rd_req       (rd_req[DMA_RD_LLR]),
      .llr_rd_req_valid (rd_req_valid[DMA_RD_LLR]),
      .llr_rd_req_ready (rd_req_ready[DMA_RD_LLR]),
      .llr_rd_data      (rd_data[DMA_RD_LLR]),
      .llr_rd_data_valid(rd_data_valid[DMA_RD_LLR]),
      .llr_rd_data_ready(rd_data_ready[DMA_RD_LLR]),
      .ctx_wr           (ctx_wr),
      .ctx_wr_valid     (ctx_wr_valid),
      .ctx_start        (ctx_start),
      .cost_wr          (cost_wr),
      .cost_wr_valid    (cost_wr_valid),
      .cost_wr_ready    (cost_wr_ready),
      .cost_wr_idle     (cost_wr_idle),
      .cw_hdr           (cw_hdr),
      .cw_hdr_valid     (cw_hdr_valid),
      .cw_hdr_ready     (cw_hdr_ready),
      .cw_data          (cw_data),
      .cw_data_valid    (cw_data_valid),
      .cw_data_ready    (cw_data_ready),
      .enc_wr_req       (wr_req[DMA_WR_ENC]),
      .enc_wr_req_valid (wr_req_valid[DMA_WR_ENC]),
      .enc_wr_req_ready (wr_req_ready[DMA_WR_ENC]),
      .enc_wr_data      (wr_data[DMA_WR_ENC]),
      .enc_wr_data_valid(wr_data_valid[DMA_WR_ENC]),
      .enc_wr_data_ready(wr_data_ready[DMA_WR_ENC]),
      .enc_wr_rsp       (wr_rsp[DMA_WR_ENC]),
      .enc_wr_rsp_valid (wr_rsp_valid[DMA_WR_ENC]),
      .enc_wr_rsp_ready (wr_rsp_ready[DMA_WR_ENC]),
      .enc_rsp          (enc_rsp),
      .enc_rsp_valid    (enc_rsp_valid),
      .enc_rsp_ready    (enc_rsp_ready),
      .busy             (ratematch_busy)
  );

  kl_decoder #(
      .Cfg(Cfg)
  ) u_decoder (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .codes            (codes),
      .entry_req        (dec_entry_req),
      .entry_req_valid  (dec_entry_req_valid),
      .entry_req_ready  (dec_entry_req_ready),
      .entry_rsp        (dec_entry_rsp),
      .entry_rsp_valid  (dec_entry_rsp_valid),
      .ctx_wr           (ctx_wr),
      .ctx_wr_valid     (ctx_wr_valid),
      .ctx_start        (ctx_start),
      .cost_wr          (cost_wr),
      .cost_wr_valid    (cost_wr_valid),
      .cost_wr_ready    (cost_wr_ready),
      .cost_wr_idle     (cost_wr_idle),
      .dec_req          (dec_req),
      .dec_req_valid    (dec_req_valid),
      .dec_req_ready    (dec_req_ready),
      .abort            (dec_abort),
      .ctx_free         (ctx_free),
      .unload_req       (unload_req),
      .unload_req_valid (unload_req_valid),
      .unload_req_ready (unload_req_ready),
      .unload_data      (unload_data),
      .unload_data_valid(unload_data_valid),
      .unload_data_ready(unload_data_ready),
      .busy             (decoder_busy)
  );

  kl_unload #(
      .Cfg(Cfg)
  ) u_unload (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .unload_req       (unload_req),
      .unload_req_valid (unload_req_valid),
      .unload_req_ready (unload_req_ready),
      .unload_data      (unload_data),
      .unload_data_valid(unload_data_valid),
      .unload_data_ready(unload_data_ready),
      .wr_req           (wr_req[DMA_WR_DEC]),
      .wr_req_valid     (wr_req_valid[DMA_WR_DEC]),
      .wr_req_ready     (wr_req_ready[DMA_WR_DEC]),
      .wr_data          (wr_data[DMA_WR_DEC]),
      .wr_data_valid    (wr_data_valid[DMA_WR_DEC]),
      .wr_data_ready    (wr_data_ready[DMA_WR_DEC]),
      .wr_rsp           (wr_rsp[DMA_WR_DEC]),
      .wr_rsp_valid     (wr_rsp_valid[DMA_WR_DEC]),
      .wr_rsp_ready     (wr_rsp_ready[DMA_WR_DEC]),
      .dec_rsp          (dec_rsp),
      .dec_rsp_valid    (dec_rsp_valid),
      .dec_rsp_ready    (dec_rsp_ready)
  );

  kl_enc #(
      .Cfg(Cfg)
  ) u_enc (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .codes          (codes),
      .entry_req      (enc_entry_req),
      .entry_req_valid(enc_entry_req_valid),
      .entry_req_ready(enc_entry_req_ready),
      .entry_rsp      (enc_entry_rsp),
      .entry_rsp_valid(enc_entry_rsp_valid),
      .enc_req        (enc_req),
      .enc_req_valid  (enc_req_valid),
      .enc_req_ready  (enc_req_ready),
      .rd_req         (rd_req[DMA_RD_INFO]),
      .rd_req_valid   (rd_req_valid[DMA_RD_INFO]),
      .rd_req_ready   (rd_req_ready[DMA_RD_INFO]),
      .rd_data        (rd_data[DMA_RD_INFO]),
      .rd_data_valid  (rd_data_valid[DMA_RD_INFO]),
      .rd_data_ready  (rd_data_ready[DMA_RD_INFO]),
      .cw_hdr         (cw_hdr),
      .cw_hdr_valid   (cw_hdr_valid),
      .cw_hdr_ready   (cw_hdr_ready),
      .cw_data        (cw_data),
      .cw_data_valid  (cw_data_valid),
      .cw_data_ready  (cw_data_ready)
  );

  // aborts reach the AXI manager only for jobs in their LLR fetch
  kl_dma #(
      .Cfg(Cfg)
  ) u_dma (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .rd_req       (rd_req),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_data      (rd_data),
      .rd_data_valid(rd_data_valid),
      .rd_data_ready(rd_data_ready),
      .wr_req       (wr_req),
      .wr_req_valid (wr_req_valid),
      .wr_req_ready (wr_req_ready),
      .wr_data      (wr_data),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .wr_rsp       (wr_rsp),
      .wr_rsp_valid (wr_rsp_valid),
      .wr_rsp_ready (wr_rsp_ready),
      .abort        (load_abort),
      .busy         (dma_busy),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

`ifndef SYNTHESIS
  // The port checks start at the second clock edge with rst_n low, because a flop whose reset
  // input starts low in simulation sees no reset edge and takes its reset value at the first edge.
  /* verilator lint_off PROCASSINIT */  // a simulation-only start flag needs its initial value
  bit reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */

  assert property (@(posedge clk) reset_seen && (!rst_n || !$past(
      rst_n
  ) || !$past(
      rst_n, 2
  )) |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid)
  else $error("klatovy_ldpc: register port active in reset or the two cycles after it");

  assert property (@(posedge clk) reset_seen && (!rst_n || !$past(
      rst_n
  ) || !$past(
      rst_n, 2
  )) |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !m_axi_bready && !m_axi_rready)
  else $error("klatovy_ldpc: memory port active in reset or the two cycles after it");
`endif

endmodule
