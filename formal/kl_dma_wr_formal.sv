// Proof harness of the write half with narrow addresses
module kl_dma_wr_formal
  import kl_pkg::*;
#(
    parameter int unsigned AddrBits = 20
) (
    input logic                                   clk,
    input kl_dma_req_t   [DMA_WR_CLIENTS-1:0]     wr_req,
    input logic          [DMA_WR_CLIENTS-1:0]     wr_req_valid,
    input kl_dma_wdata_t [DMA_WR_CLIENTS-1:0]     wr_data,
    input logic          [DMA_WR_CLIENTS-1:0]     wr_data_valid,
    input logic          [DMA_WR_CLIENTS-1:0]     wr_rsp_ready,
    input logic                                   m_axi_awready,
    input logic                                   m_axi_wready,
    input logic          [KL_CFG.axi_id_bits-1:0] m_axi_bid,
    input logic          [1:0]                    m_axi_bresp,
    input logic                                   m_axi_bvalid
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

  logic [DMA_WR_CLIENTS-1:0] wr_req_ready;
  logic [DMA_WR_CLIENTS-1:0] wr_data_ready;
  kl_dma_wrsp_t [DMA_WR_CLIENTS-1:0] wr_rsp;
  logic [DMA_WR_CLIENTS-1:0] wr_rsp_valid;
  logic busy;
  logic [KL_CFG.axi_id_bits-1:0] m_axi_awid;
  logic [AddrBits-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic m_axi_awvalid;
  logic [DATA_BITS-1:0] m_axi_wdata;
  logic [DATA_BYTES-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;

  kl_dma_wr #(
      .Cfg(Cfg)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_req       (wr_req),
      .wr_req_valid (wr_req_valid),
      .wr_req_ready (wr_req_ready),
      .wr_data      (wr_data),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .wr_rsp       (wr_rsp),
      .wr_rsp_valid (wr_rsp_valid),
      .wr_rsp_ready (wr_rsp_ready),
      .busy         (busy),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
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
      .m_axi_bready (m_axi_bready)
  );

endmodule
