// AXI4 manager shared by the descriptor, LLR, information, completion and
// output traffic. Reads and writes run in two independent halves. Both cut
// requests into INCR bursts of 16-byte beats that end on a burst boundary, and
// the ID of every burst is its client's number.
module kl_dma
  import kl_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter type req_t = kl_dma_req_t,
    parameter type rdata_t = kl_dma_rdata_t,
    parameter type wdata_t = kl_dma_wdata_t,
    parameter type wrsp_t = kl_dma_wrsp_t,
    localparam int unsigned AddrBits = Cfg.axi_addr_bits,
    localparam int unsigned DataBits = Cfg.axi_data_bits,
    localparam int unsigned IdBits = Cfg.axi_id_bits
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  req_t      [DMA_RD_CLIENTS-1:0] rd_req,
    input  logic      [DMA_RD_CLIENTS-1:0] rd_req_valid,
    output logic      [DMA_RD_CLIENTS-1:0] rd_req_ready,
    output rdata_t    [DMA_RD_CLIENTS-1:0] rd_data,
    output logic      [DMA_RD_CLIENTS-1:0] rd_data_valid,
    input  logic      [DMA_RD_CLIENTS-1:0] rd_data_ready,
    input  req_t      [DMA_WR_CLIENTS-1:0] wr_req,
    input  logic      [DMA_WR_CLIENTS-1:0] wr_req_valid,
    output logic      [DMA_WR_CLIENTS-1:0] wr_req_ready,
    input  wdata_t    [DMA_WR_CLIENTS-1:0] wr_data,
    input  logic      [DMA_WR_CLIENTS-1:0] wr_data_valid,
    output logic      [DMA_WR_CLIENTS-1:0] wr_data_ready,
    output wrsp_t     [DMA_WR_CLIENTS-1:0] wr_rsp,
    output logic      [DMA_WR_CLIENTS-1:0] wr_rsp_valid,
    input  logic      [DMA_WR_CLIENTS-1:0] wr_rsp_ready,
    /* verilator lint_off SYMRSVDWORD */  // abort is the pipeline's name for the signal
    input  kl_abort_t                      abort,
    /* verilator lint_on SYMRSVDWORD */
    output logic                           busy,
    output logic      [        IdBits-1:0] m_axi_awid,
    output logic      [      AddrBits-1:0] m_axi_awaddr,
    output logic      [               7:0] m_axi_awlen,
    output logic      [               2:0] m_axi_awsize,
    output logic      [               1:0] m_axi_awburst,
    output logic                           m_axi_awlock,
    output logic      [               3:0] m_axi_awcache,
    output logic      [               2:0] m_axi_awprot,
    output logic                           m_axi_awvalid,
    input  logic                           m_axi_awready,
    output logic      [      DataBits-1:0] m_axi_wdata,
    output logic      [    DataBits/8-1:0] m_axi_wstrb,
    output logic                           m_axi_wlast,
    output logic                           m_axi_wvalid,
    input  logic                           m_axi_wready,
    input  logic      [        IdBits-1:0] m_axi_bid,
    input  logic      [               1:0] m_axi_bresp,
    input  logic                           m_axi_bvalid,
    output logic                           m_axi_bready,
    output logic      [        IdBits-1:0] m_axi_arid,
    output logic      [      AddrBits-1:0] m_axi_araddr,
    output logic      [               7:0] m_axi_arlen,
    output logic      [               2:0] m_axi_arsize,
    output logic      [               1:0] m_axi_arburst,
    output logic                           m_axi_arlock,
    output logic      [               3:0] m_axi_arcache,
    output logic      [               2:0] m_axi_arprot,
    output logic                           m_axi_arvalid,
    input  logic                           m_axi_arready,
    input  logic      [        IdBits-1:0] m_axi_rid,
    input  logic      [      DataBits-1:0] m_axi_rdata,
    input  logic      [               1:0] m_axi_rresp,
    input  logic                           m_axi_rlast,
    input  logic                           m_axi_rvalid,
    output logic                           m_axi_rready
);

  localparam logic [2:0] BeatSize = 3'($clog2(DataBits / 8));
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiable = 4'b0011;

  logic rd_busy;
  logic wr_busy;

  kl_dma_rd #(
      .Cfg    (Cfg),
      .req_t  (req_t),
      .rdata_t(rdata_t)
  ) u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req       (rd_req),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_data      (rd_data),
      .rd_data_valid(rd_data_valid),
      .rd_data_ready(rd_data_ready),
      .abort        (abort),
      .busy         (rd_busy),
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

  kl_dma_wr #(
      .Cfg    (Cfg),
      .req_t  (req_t),
      .wdata_t(wdata_t),
      .wrsp_t (wrsp_t)
  ) u_wr (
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
      .busy         (wr_busy),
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

  assign busy = rd_busy || wr_busy;

  // fixed burst attributes
  assign m_axi_awsize = BeatSize;
  assign m_axi_awburst = BurstIncr;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = CacheModifiable;
  assign m_axi_awprot = '0;
  assign m_axi_arsize = BeatSize;
  assign m_axi_arburst = BurstIncr;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = CacheModifiable;
  assign m_axi_arprot = '0;

endmodule
