// Proof harness of the write half, sized by its parameters
module kl_dma_wr_formal
  import kl_pkg::*;
#(
    parameter int unsigned AddrBits = 20,
    parameter int unsigned DataBits = DATA_BITS,
    parameter int unsigned MaxWrites = KL_CFG.axi_max_writes,
    parameter int unsigned MaxBurst = KL_CFG.axi_max_burst,
    // Write clients ask for at most an encoder output of a few KB, so the write proofs
    // keep 16-bit lengths, with the request's top bit at 0, which takes a third off
    // the stream job against the full width.
    parameter int unsigned LenBits = 16,
    // clients from this number up send no requests
    parameter int unsigned Clients = DMA_WR_CLIENTS,
    // most cycles that AW or W waits for its ready, or that B stays idle while a response is
    // owed, where -1 leaves them free
    parameter int AwStall = -1,
    parameter int WStall = -1,
    parameter int BIdle = -1,
    // clients that offer each data beat as soon as it is owed and take every response at once
    parameter bit Prompt = 1'b0,
    localparam int unsigned Bytes = DataBits / 8
) (
    input logic                                            clk,
    input logic          [DMA_WR_CLIENTS-1:0][AddrBits-1:0] wr_addr,
    input logic          [DMA_WR_CLIENTS-1:0][ LenBits-1:0] wr_len,
    input kl_job_t       [DMA_WR_CLIENTS-1:0]              wr_job,
    input logic          [DMA_WR_CLIENTS-1:0]              wr_req_valid,
    input logic          [DMA_WR_CLIENTS-1:0][DataBits-1:0] wr_beat,
    input logic          [DMA_WR_CLIENTS-1:0]              wr_beat_last,
    input logic          [DMA_WR_CLIENTS-1:0]              wr_data_valid,
    input logic          [DMA_WR_CLIENTS-1:0]              wr_rsp_ready,
    input logic                                            m_axi_awready,
    input logic                                            m_axi_wready,
    input logic          [KL_CFG.axi_id_bits-1:0]          m_axi_bid,
    input logic          [1:0]                             m_axi_bresp,
    input logic                                            m_axi_bvalid
);

  function automatic kl_cfg_t formal_cfg();
    kl_cfg_t cfg;
    cfg = KL_CFG;
    cfg.axi_addr_bits = AddrBits;
    cfg.axi_data_bits = DataBits;
    cfg.axi_max_writes = MaxWrites;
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
    logic [DataBits-1:0] data;
    logic                last;
  } wdata_t;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  req_t [DMA_WR_CLIENTS-1:0] wr_req;
  wdata_t [DMA_WR_CLIENTS-1:0] wr_data;

  for (genvar client = 0; client < DMA_WR_CLIENTS; client++) begin : g_client
    assign wr_req[client] = '{addr: wr_addr[client], len: wr_len[client], job: wr_job[client]};
    assign wr_data[client] = '{data: wr_beat[client], last: wr_beat_last[client]};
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
  logic [DataBits-1:0] m_axi_wdata;
  logic [DataBits/8-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;

  kl_dma_wr #(
      .Cfg    (Cfg),
      .req_t  (req_t),
      .wdata_t(wdata_t)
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

  bind kl_dma_wr kl_dma_wr_props #(
      .Cfg  (Cfg),
      .req_t(req_t)
  ) u_props (
      .wr_data_last({wr_data[2].last, wr_data[1].last, wr_data[0].last}),
      .*
  );

  // reduced traffic
  for (genvar client = Clients; client < DMA_WR_CLIENTS; client++) begin : g_idle
    env_idle: assume property (@(posedge clk) !wr_req_valid[client]);
  end

  logic [3:0] aw_wait_q;
  logic [3:0] w_wait_q;
  logic [3:0] b_wait_q;
  logic [5:0] aw_count_q;
  logic [5:0] w_count_q;
  logic [5:0] b_count_q;
  logic b_owed;

  // a B is owed for every burst whose AW and last W have both been taken
  assign b_owed = (aw_count_q < w_count_q ? aw_count_q : w_count_q) != b_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_wait_q <= '0;
      w_wait_q <= '0;
      b_wait_q <= '0;
      aw_count_q <= '0;
      w_count_q <= '0;
      b_count_q <= '0;
    end else begin
      aw_wait_q <= m_axi_awvalid && !m_axi_awready ? aw_wait_q + 1'b1 : '0;
      w_wait_q <= m_axi_wvalid && !m_axi_wready ? w_wait_q + 1'b1 : '0;
      b_wait_q <= b_owed && !m_axi_bvalid ? b_wait_q + 1'b1 : '0;
      aw_count_q <= aw_count_q + 6'(m_axi_awvalid && m_axi_awready);
      w_count_q <= w_count_q + 6'(m_axi_wvalid && m_axi_wready && m_axi_wlast);
      b_count_q <= b_count_q + 6'(m_axi_bvalid && m_axi_bready);
    end
  end

  if (AwStall >= 0) begin : g_aw_stall
    env_aw_stall: assume property (@(posedge clk) aw_wait_q <= 4'(AwStall));
  end
  if (WStall >= 0) begin : g_w_stall
    env_w_stall: assume property (@(posedge clk) w_wait_q <= 4'(WStall));
  end
  if (BIdle >= 0) begin : g_b_idle
    env_b_idle: assume property (@(posedge clk) b_wait_q <= 4'(BIdle));
  end

  if (Prompt) begin : g_prompt
    for (genvar client = 0; client < Clients; client++) begin : g_client
      logic [LenBits+1:0] owed_q;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          owed_q <= '0;
        end else begin
          owed_q <= owed_q
              + (wr_req_valid[client] && wr_req_ready[client]
                 ? (LenBits + 2)'((wr_len[client] + Bytes - 1) / Bytes) : '0)
              - (LenBits + 2)'(wr_data_valid[client] && wr_data_ready[client]);
        end
      end

      env_data_prompt: assume property (@(posedge clk) owed_q == '0 || wr_data_valid[client]);
      env_rsp_prompt: assume property (@(posedge clk) wr_rsp_ready[client]);
    end
  end

  // responses that a client has taken, to show that the bound reaches them
  logic [DMA_WR_CLIENTS-1:0][1:0] ended_q;

  always_ff @(posedge clk) begin
    for (int client = 0; client < DMA_WR_CLIENTS; client++) begin
      if (!rst_n) begin
        ended_q[client] <= '0;
      end else if (wr_rsp_valid[client] && wr_rsp_ready[client] && ended_q[client] != 2'd3) begin
        ended_q[client] <= ended_q[client] + 1'b1;
      end
    end
  end

  // AXI beats of the first two requests of each client and the beats of its AWs, to show
  // that the bound reaches their W bursts
  logic [DMA_WR_CLIENTS-1:0][1:0] accepted_q;
  logic [DMA_WR_CLIENTS-1:0][5:0] wanted_q;
  logic [DMA_WR_CLIENTS-1:0][5:0] issued_q;
  logic [1:0] issued_each;

  always_ff @(posedge clk) begin
    for (int client = 0; client < DMA_WR_CLIENTS; client++) begin
      if (!rst_n) begin
        accepted_q[client] <= '0;
        wanted_q[client] <= '0;
        issued_q[client] <= '0;
      end else begin
        if (wr_req_valid[client] && wr_req_ready[client] && accepted_q[client] != 2'd2) begin
          accepted_q[client] <= accepted_q[client] + 1'b1;
          wanted_q[client] <= wanted_q[client] + 6'((32'(wr_addr[client]) % Bytes + 32'(wr_len[client])
              + Bytes - 1) / Bytes);
        end
        if (m_axi_awvalid && m_axi_awready && m_axi_awid == KL_CFG.axi_id_bits'(client)) begin
          issued_q[client] <= issued_q[client] + 6'(m_axi_awlen) + 1'b1;
        end
      end
    end
  end

  for (genvar client = 0; client < 2; client++) begin : g_issued
    assign issued_each[client] = accepted_q[client] == 2'd2 && issued_q[client] >= wanted_q[client];
  end

  two_each_written: cover property (@(posedge clk) rst_n && issued_each[0] && (Clients < 2 || issued_each[1])
      && w_count_q == aw_count_q);

  two_each: cover property (@(posedge clk) rst_n && ended_q[0] >= 2'd2 && (Clients < 2 || ended_q[1] >= 2'd2));

endmodule
