// Job queue with the register block in front, for the kl_jobq testbench
module tb_kl_jobq
  import kl_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    localparam int unsigned AddrBits = Cfg.axil_addr_bits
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

    output kl_dma_req_t   desc_rd_req,
    output logic          desc_rd_req_valid,
    input  logic          desc_rd_req_ready,
    input  kl_dma_rdata_t desc_rd_data,
    input  logic          desc_rd_data_valid,
    output logic          desc_rd_data_ready,
    output kl_dma_req_t   cpl_wr_req,
    output logic          cpl_wr_req_valid,
    input  logic          cpl_wr_req_ready,
    output kl_dma_wdata_t cpl_wr_data,
    output logic          cpl_wr_data_valid,
    input  logic          cpl_wr_data_ready,
    input  kl_dma_wrsp_t  cpl_wr_rsp,
    input  logic          cpl_wr_rsp_valid,
    output logic          cpl_wr_rsp_ready,
    input  logic          dma_busy,

    output kl_load_req_t                  load_req,
    output logic                          load_req_valid,
    input  logic                          load_req_ready,
    input  kl_load_rsp_t                  load_rsp,
    input  logic                          load_rsp_valid,
    output logic                          load_rsp_ready,
    output kl_slot_inv_t                  slot_inv,
    output kl_abort_t                     load_abort,
    input  logic         [HARQ_SLOTS-1:0] slot_valid,

    output kl_dec_req_t  dec_req,
    output logic         dec_req_valid,
    input  logic         dec_req_ready,
    output kl_abort_t    dec_abort,
    input  kl_ctx_free_t ctx_free,
    input  kl_dec_rsp_t  dec_rsp,
    input  logic         dec_rsp_valid,
    output logic         dec_rsp_ready,

    output kl_enc_req_t enc_req,
    output logic        enc_req_valid,
    input  logic        enc_req_ready,
    input  kl_enc_rsp_t enc_rsp,
    input  logic        enc_rsp_valid,
    output logic        enc_rsp_ready,

    output kl_hist_event_t hist_event,
    output logic           hist_event_valid,
    input  logic           hist_event_ready
);

  localparam int unsigned IndexBits = 15;

  kl_code_table_t codes;
  kl_entry_rsp_t dec_entry_rsp;
  kl_entry_rsp_t enc_entry_rsp;
  logic dec_entry_req_ready;
  logic enc_entry_req_ready;
  logic dec_entry_rsp_valid;
  logic enc_entry_rsp_valid;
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
  logic unused_tb;

  assign unused_tb = ^{
    dec_entry_rsp,
    enc_entry_rsp,
    dec_entry_req_ready,
    enc_entry_req_ready,
    dec_entry_rsp_valid,
    enc_entry_rsp_valid
  };

  kl_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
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
      .dec_entry_req      ('0),
      .dec_entry_req_valid(1'b0),
      .dec_entry_req_ready(dec_entry_req_ready),
      .dec_entry_rsp      (dec_entry_rsp),
      .dec_entry_rsp_valid(dec_entry_rsp_valid),
      .enc_entry_req      ('0),
      .enc_entry_req_valid(1'b0),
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
      .hist_ctrl          (),
      .hist_clear_valid   (),
      .hist_clear_mask    (),
      .hist_rd_req        (),
      .hist_rd_req_valid  (),
      .hist_rd_req_ready  (1'b1),
      .hist_rd_rsp        ('0),
      .hist_rd_rsp_valid  (1'b0),
      .hist_busy          (1'b0)
  );

  kl_jobq #(
      .Cfg(Cfg)
  ) u_jobq (
      .clk               (clk),
      .rst_n             (rst_n),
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
      .code_in_use       (code_in_use),
      .codes             (codes),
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
      .desc_rd_req       (desc_rd_req),
      .desc_rd_req_valid (desc_rd_req_valid),
      .desc_rd_req_ready (desc_rd_req_ready),
      .desc_rd_data      (desc_rd_data),
      .desc_rd_data_valid(desc_rd_data_valid),
      .desc_rd_data_ready(desc_rd_data_ready),
      .cpl_wr_req        (cpl_wr_req),
      .cpl_wr_req_valid  (cpl_wr_req_valid),
      .cpl_wr_req_ready  (cpl_wr_req_ready),
      .cpl_wr_data       (cpl_wr_data),
      .cpl_wr_data_valid (cpl_wr_data_valid),
      .cpl_wr_data_ready (cpl_wr_data_ready),
      .cpl_wr_rsp        (cpl_wr_rsp),
      .cpl_wr_rsp_valid  (cpl_wr_rsp_valid),
      .cpl_wr_rsp_ready  (cpl_wr_rsp_ready),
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

endmodule
