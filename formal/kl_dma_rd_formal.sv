// Proof harness of the read half, sized by its parameters
module kl_dma_rd_formal
  import kl_pkg::*;
#(
    parameter int unsigned AddrBits = 20,
    parameter int unsigned DataBits = DATA_BITS,
    parameter int unsigned MaxReads = KL_CFG.axi_max_reads,
    parameter int unsigned MaxBurst = KL_CFG.axi_max_burst,
    parameter int unsigned LenBits = DMA_LEN_BITS,
    // clients from this number up send no requests
    parameter int unsigned Clients = DMA_RD_CLIENTS,
    // most cycles that an AR waits for ARREADY, or that R stays idle while a burst is in
    // flight, where -1 leaves them free
    parameter int ArStall = -1,
    parameter int RIdle = -1,
    localparam int unsigned Bytes = DataBits / 8
) (
    input logic                                            clk,
    input logic      [DMA_RD_CLIENTS-1:0][AddrBits-1:0]    rd_addr,
    input logic      [DMA_RD_CLIENTS-1:0][ LenBits-1:0]    rd_len,
    input kl_job_t   [DMA_RD_CLIENTS-1:0]                  rd_job,
    input logic      [DMA_RD_CLIENTS-1:0]                  rd_req_valid,
    input logic      [DMA_RD_CLIENTS-1:0]                  rd_data_ready,
    input kl_abort_t                                       abort,
    input logic                                            m_axi_arready,
    input logic      [KL_CFG.axi_id_bits-1:0]              m_axi_rid,
    input logic      [          DataBits-1:0]              m_axi_rdata,
    input logic      [                   1:0]              m_axi_rresp,
    input logic                                            m_axi_rlast,
    input logic                                            m_axi_rvalid
);

  function automatic kl_cfg_t formal_cfg();
    kl_cfg_t cfg;
    cfg = KL_CFG;
    cfg.axi_addr_bits = AddrBits;
    cfg.axi_data_bits = DataBits;
    cfg.axi_max_reads = MaxReads;
    cfg.axi_max_burst = MaxBurst;
    return cfg;
  endfunction

  localparam kl_cfg_t Cfg = formal_cfg();

  typedef struct packed {
    logic [AddrBits-1:0] addr;
    logic [LenBits-1:0]  len;
    kl_job_t             job;
  } req_t;

  typedef struct packed {
    logic [DataBits-1:0]    data;
    logic [$clog2(Bytes):0] count;
    logic                   last;
    logic                   err;
    kl_job_t                job;
  } rdata_t;

  req_t [DMA_RD_CLIENTS-1:0] rd_req;

  for (genvar client = 0; client < DMA_RD_CLIENTS; client++) begin : g_req
    assign rd_req[client] = '{addr: rd_addr[client], len: rd_len[client], job: rd_job[client]};
  end

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  rdata_t [DMA_RD_CLIENTS-1:0] rd_data;
  logic [DMA_RD_CLIENTS-1:0] rd_req_ready;
  logic [DMA_RD_CLIENTS-1:0] rd_data_valid;
  logic busy;
  logic [KL_CFG.axi_id_bits-1:0] m_axi_arid;
  logic [AddrBits-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic m_axi_arvalid;
  logic m_axi_rready;

  kl_dma_rd #(
      .Cfg    (Cfg),
      .req_t  (req_t),
      .rdata_t(rdata_t)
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

  bind kl_dma_rd kl_dma_rd_props #(
      .Cfg    (Cfg),
      .req_t  (req_t),
      .rdata_t(rdata_t)
  ) u_props (
      .*
  );

  // reduced traffic
  for (genvar client = 0; client < DMA_RD_CLIENTS; client++) begin : g_traffic
    if (client >= Clients) begin : g_idle
      env_idle: assume property (@(posedge clk) !rd_req_valid[client]);
    end
  end

  logic [3:0] ar_wait_q;
  logic [3:0] r_wait_q;
  logic [3:0] in_flight_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_wait_q <= '0;
      r_wait_q <= '0;
      in_flight_q <= '0;
    end else begin
      ar_wait_q <= m_axi_arvalid && !m_axi_arready ? ar_wait_q + 1'b1 : '0;
      r_wait_q <= in_flight_q != '0 && !m_axi_rvalid ? r_wait_q + 1'b1 : '0;
      in_flight_q <= in_flight_q + 4'(m_axi_arvalid && m_axi_arready)
          - 4'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
    end
  end

  if (ArStall >= 0) begin : g_ar_stall
    env_ar_stall: assume property (@(posedge clk) ar_wait_q <= 4'(ArStall));
  end
  if (RIdle >= 0) begin : g_r_idle
    env_r_idle: assume property (@(posedge clk) r_wait_q <= 4'(RIdle));
  end

  // requests whose last beat a client has taken, to show that the bound reaches them
  logic [DMA_RD_CLIENTS-1:0][1:0] ended_q;

  always_ff @(posedge clk) begin
    for (int client = 0; client < DMA_RD_CLIENTS; client++) begin
      if (!rst_n) begin
        ended_q[client] <= '0;
      end else if (rd_data_valid[client] && rd_data_ready[client] && rd_data[client].last
                   && !rd_data[client].err && ended_q[client] != 2'd3) begin
        ended_q[client] <= ended_q[client] + 1'b1;
      end
    end
  end

  two_each: cover property (@(posedge clk) rst_n && ended_q[0] >= 2'd2 && (Clients < 2 || ended_q[1] >= 2'd2));

endmodule
