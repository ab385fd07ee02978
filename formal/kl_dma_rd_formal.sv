// Proof harness of the read half with narrow addresses
module kl_dma_rd_formal
  import kl_pkg::*;
#(
    parameter int unsigned AddrBits = 20
) (
    input logic                                   clk,
    input kl_dma_req_t   [DMA_RD_CLIENTS-1:0]     rd_req,
    input logic          [DMA_RD_CLIENTS-1:0]     rd_req_valid,
    input logic          [DMA_RD_CLIENTS-1:0]     rd_data_ready,
    input kl_abort_t                              abort,
    input logic                                   m_axi_arready,
    input logic          [KL_CFG.axi_id_bits-1:0] m_axi_rid,
    input logic          [DATA_BITS-1:0]          m_axi_rdata,
    input logic          [1:0]                    m_axi_rresp,
    input logic                                   m_axi_rlast,
    input logic                                   m_axi_rvalid
);

  function automatic kl_cfg_t formal_cfg();
    kl_cfg_t cfg;
    cfg = KL_CFG;
    cfg.axi_addr_bits = AddrBits;
    return cfg;
  endfunction

  localparam kl_cfg_t Cfg = formal_cfg();

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  kl_dma_rdata_t [DMA_RD_CLIENTS-1:0] rd_data;
  logic [DMA_RD_CLIENTS-1:0] rd_req_ready;
  logic [DMA_RD_CLIENTS-1:0] rd_data_valid;
  logic busy;
  logic [KL_CFG.axi_id_bits-1:0] m_axi_arid;
  logic [AddrBits-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic m_axi_arvalid;
  logic m_axi_rready;

  kl_dma_rd #(
      .Cfg(Cfg)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req       (rd_req),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_data      (rd_data),
      .rd_data_valid(rd_data_valid),
      .rd_data_ready(rd_data_ready),
      .abort        (abort),
      .busy         (busy),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

endmodule
