// Write half of the AXI4 manager. Each client port buffers and plans its own
// bursts, and we pick one ready burst per cycle round robin. The W streamer
// reads the burst back through a three-beat prefetch, so WVALID stays high to
// the last beat. A client gets one response per request after its last B.
module kl_dma_wr
  import kl_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter type req_t = kl_dma_req_t,
    parameter type wdata_t = kl_dma_wdata_t,
    parameter type wrsp_t = kl_dma_wrsp_t,
    localparam int unsigned AddrBits = Cfg.axi_addr_bits,
    localparam int unsigned DataBits = Cfg.axi_data_bits,
    localparam int unsigned IdBits = Cfg.axi_id_bits
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  req_t   [DMA_WR_CLIENTS-1:0] wr_req,
    input  logic   [DMA_WR_CLIENTS-1:0] wr_req_valid,
    output logic   [DMA_WR_CLIENTS-1:0] wr_req_ready,
    input  wdata_t [DMA_WR_CLIENTS-1:0] wr_data,
    input  logic   [DMA_WR_CLIENTS-1:0] wr_data_valid,
    output logic   [DMA_WR_CLIENTS-1:0] wr_data_ready,
    output wrsp_t  [DMA_WR_CLIENTS-1:0] wr_rsp,
    output logic   [DMA_WR_CLIENTS-1:0] wr_rsp_valid,
    input  logic   [DMA_WR_CLIENTS-1:0] wr_rsp_ready,
    output logic                        busy,
    output logic   [        IdBits-1:0] m_axi_awid,
    output logic   [      AddrBits-1:0] m_axi_awaddr,
    output logic   [               7:0] m_axi_awlen,
    output logic                        m_axi_awvalid,
    input  logic                        m_axi_awready,
    output logic   [      DataBits-1:0] m_axi_wdata,
    output logic   [    DataBits/8-1:0] m_axi_wstrb,
    output logic                        m_axi_wlast,
    output logic                        m_axi_wvalid,
    input  logic                        m_axi_wready,
    input  logic   [        IdBits-1:0] m_axi_bid,
    input  logic   [               1:0] m_axi_bresp,
    input  logic                        m_axi_bvalid,
    output logic                        m_axi_bready
);

  localparam int unsigned Clients = DMA_WR_CLIENTS;
  localparam int unsigned ClientBits = $clog2(Clients);
  localparam int unsigned MaxWrites = Cfg.axi_max_writes;
  localparam int unsigned OutBits = $clog2(MaxWrites + 1);
  localparam int unsigned MaxBurst = Cfg.axi_max_burst;
  localparam int unsigned BeatBits = $clog2(MaxBurst);
  localparam int unsigned Bytes = DataBits / 8;
  localparam int unsigned OffsetBits = $clog2(Bytes);
  localparam int unsigned BeatAddrBits = AddrBits - OffsetBits;
  localparam int unsigned RspDepth = 2;
  localparam int unsigned RspBits = $clog2(RspDepth + 1);
  localparam int unsigned PrefetchDepth = 3;
  localparam int unsigned PrefetchBits = $clog2(PrefetchDepth + 1);

  typedef logic [ClientBits-1:0] client_t;

  typedef struct packed {
    client_t             client;
    logic [BeatBits-1:0] last_beat;
  } order_t;

  typedef struct packed {
    logic    last;
    kl_job_t job;
  } track_t;

  typedef struct packed {
    logic [DataBits-1:0] data;
    logic [Bytes-1:0]    strb;
    logic                last;
  } beat_t;

  // client ports
  logic [BeatAddrBits-1:0] burst_addr[Clients];
  logic [BeatBits:0] burst_beats[Clients];
  logic [Clients-1:0] burst_last;
  kl_job_t burst_job[Clients];
  logic [Clients-1:0] burst_valid;
  logic [Clients-1:0] burst_take;
  logic [Clients-1:0] buf_rd_en;
  logic [DataBits-1:0] buf_rd_data[Clients];
  logic [Bytes-1:0] buf_rd_strb[Clients];
  logic [Clients-1:0] port_busy;

  for (genvar client = 0; client < Clients; client++) begin : g_port
    kl_dma_wr_port #(
        .Cfg    (Cfg),
        .req_t  (req_t),
        .wdata_t(wdata_t)
    ) u_port (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (wr_req[client]),
        .req_valid  (wr_req_valid[client]),
        .req_ready  (wr_req_ready[client]),
        .data       (wr_data[client]),
        .data_valid (wr_data_valid[client]),
        .data_ready (wr_data_ready[client]),
        .burst_addr (burst_addr[client]),
        .burst_beats(burst_beats[client]),
        .burst_last (burst_last[client]),
        .burst_job  (burst_job[client]),
        .burst_valid(burst_valid[client]),
        .burst_take (burst_take[client]),
        .buf_rd_en  (buf_rd_en[client]),
        .buf_rd_data(buf_rd_data[client]),
        .buf_rd_strb(buf_rd_strb[client]),
        .busy       (port_busy[client])
    );
  end

  // address arbitration; a request's last burst needs a free response entry
  logic aw_valid_q;
  client_t aw_id_q;
  logic [BeatAddrBits-1:0] aw_addr_q;
  logic [BeatBits-1:0] aw_len_q;
  client_t aw_last_q;
  logic [OutBits-1:0] outstanding_q;
  logic [RspBits-1:0] rsp_credit_q[Clients];
  logic [Clients-1:0] offer;
  logic aw_grant;
  client_t aw_winner;
  logic order_full;
  order_t order_new;

  for (genvar client = 0; client < Clients; client++) begin : g_offer
    assign offer[client] = burst_valid[client]
        && (!burst_last[client] || rsp_credit_q[client] < RspBits'(RspDepth));
    assign burst_take[client] = aw_grant && aw_winner == client_t'(client);
  end

  kl_dma_pick #(
      .Cfg    (Cfg),
      .Clients(Clients)
  ) u_aw_pick (
      .request(offer),
      .last   (aw_last_q),
      .winner (aw_winner)
  );

  assign aw_grant = (!aw_valid_q || m_axi_awready) && |offer
      && outstanding_q < OutBits'(MaxWrites) && !order_full;
  // The winner's burst is picked by comparing against every client instead of an
  // index, because a client number of ClientBits could point past the last client.
  logic [BeatAddrBits-1:0] win_addr;
  logic [BeatBits:0] win_beats;

  always_comb begin
    win_addr  = '0;
    win_beats = '0;
    for (int client = 0; client < Clients; client++) begin
      if (aw_winner == client_t'(client)) begin
        win_addr  = burst_addr[client];
        win_beats = burst_beats[client];
      end
    end
  end

  assign order_new.client = aw_winner;
  assign order_new.last_beat = BeatBits'(win_beats - 1'b1);

  // W streamer
  order_t order_head;
  logic order_empty;
  logic order_pop;
  logic [BeatBits-1:0] w_beat_q;
  logic read_valid_q;
  client_t read_client_q;
  logic read_last_q;
  logic [PrefetchBits-1:0] prefetch_count;
  logic prefetch_empty;
  logic read_now;
  beat_t prefetch_in;
  beat_t prefetch_head;

  kl_dma_fifo #(
      .Cfg   (Cfg),
      .Depth (MaxWrites),
      .data_t(order_t)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_grant),
      .push_data(order_new),
      .pop      (order_pop),
      .head     (order_head),
      .empty    (order_empty),
      .full     (order_full),
      /* verilator lint_off PINCONNECTEMPTY */  // empty and full are enough here
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign read_now = !order_empty && {1'b0, prefetch_count} + (PrefetchBits + 1)'(read_valid_q)
      < (PrefetchBits + 1)'(PrefetchDepth);
  assign order_pop = read_now && w_beat_q == order_head.last_beat;

  for (genvar client = 0; client < Clients; client++) begin : g_read
    assign buf_rd_en[client] = read_now && order_head.client == client_t'(client);
  end

  always_comb begin
    prefetch_in.data = '0;
    prefetch_in.strb = '0;
    prefetch_in.last = read_last_q;
    for (int client = 0; client < Clients; client++) begin
      if (read_client_q == client_t'(client)) begin
        prefetch_in.data = buf_rd_data[client];
        prefetch_in.strb = buf_rd_strb[client];
      end
    end
  end

  kl_dma_fifo #(
      .Cfg   (Cfg),
      .Depth (PrefetchDepth),
      .data_t(beat_t)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_valid_q),
      .push_data(prefetch_in),
      .pop      (m_axi_wvalid && m_axi_wready),
      .head     (prefetch_head),
      .empty    (prefetch_empty),
      /* verilator lint_off PINCONNECTEMPTY */  // the count covers it
      .full     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .count    (prefetch_count)
  );

  // B responses
  logic bready_q;
  logic b_valid_q;
  logic [IdBits-1:0] b_id_q;
  logic b_error_q;
  logic b_known;
  client_t b_client;
  logic [Clients-1:0] err_acc_q;
  track_t track_head[Clients];
  logic [Clients-1:0] track_empty;
  logic [Clients-1:0] rsp_empty;
  wrsp_t rsp_new;

  logic b_track_empty;
  track_t b_track_head;
  logic b_err_acc;

  assign b_client = (b_id_q < IdBits'(Clients)) ? client_t'(b_id_q) : '0;

  always_comb begin
    b_track_empty = 1'b1;
    b_track_head  = '0;
    b_err_acc     = 1'b0;
    for (int client = 0; client < Clients; client++) begin
      if (b_client == client_t'(client)) begin
        b_track_empty = track_empty[client];
        b_track_head  = track_head[client];
        b_err_acc     = err_acc_q[client];
      end
    end
  end

  assign b_known = b_valid_q && b_id_q < IdBits'(Clients) && !b_track_empty;

  always_comb begin
    rsp_new = '0;
    rsp_new.job = b_track_head.job;
    rsp_new.err = b_err_acc || b_error_q;
  end

  for (genvar client = 0; client < Clients; client++) begin : g_track
    track_t track_new;
    logic   track_pop;
    logic   rsp_push;

    assign track_new.last = burst_last[client];
    assign track_new.job = burst_job[client];
    assign track_pop = b_known && b_client == client_t'(client);
    assign rsp_push = track_pop && track_head[client].last;

    kl_dma_fifo #(
        .Cfg   (Cfg),
        .Depth (MaxWrites),
        .data_t(track_t)
    ) u_track (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (burst_take[client]),
        .push_data(track_new),
        .pop      (track_pop),
        .head     (track_head[client]),
        .empty    (track_empty[client]),
        /* verilator lint_off PINCONNECTEMPTY */  // bounded by the outstanding count
        .full     (),
        .count    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    kl_dma_fifo #(
        .Cfg   (Cfg),
        .Depth (RspDepth),
        .data_t(wrsp_t)
    ) u_rsp (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (rsp_push),
        .push_data(rsp_new),
        .pop      (wr_rsp_valid[client] && wr_rsp_ready[client]),
        .head     (wr_rsp[client]),
        .empty    (rsp_empty[client]),
        /* verilator lint_off PINCONNECTEMPTY */  // bounded by the response credits
        .full     (),
        .count    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign wr_rsp_valid[client] = !rsp_empty[client];
  end

  // EXOKAY counts as OKAY
  logic unused_resp;
  assign unused_resp = m_axi_bresp[0];

  always_ff @(posedge clk) begin
    if (m_axi_bvalid && bready_q) begin
      b_id_q <= m_axi_bid;
      b_error_q <= m_axi_bresp[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_id_q <= '0;
      aw_addr_q <= '0;
      aw_len_q <= '0;
      aw_last_q <= '0;
      outstanding_q <= '0;
      w_beat_q <= '0;
      read_valid_q <= 1'b0;
      read_client_q <= '0;
      read_last_q <= 1'b0;
      bready_q <= 1'b0;
      b_valid_q <= 1'b0;
      err_acc_q <= '0;
      for (int client = 0; client < Clients; client++) begin
        rsp_credit_q[client] <= '0;
      end
    end else begin
      // address channel
      if (m_axi_awready) begin
        aw_valid_q <= 1'b0;
      end
      if (aw_grant) begin
        aw_valid_q <= 1'b1;
        aw_id_q <= aw_winner;
        aw_addr_q <= win_addr;
        aw_len_q <= order_new.last_beat;
        aw_last_q <= aw_winner;
      end
      outstanding_q <= outstanding_q + OutBits'(aw_grant) - OutBits'(b_known);

      // buffer reads for the W channel
      read_valid_q  <= read_now;
      if (read_now) begin
        read_client_q <= order_head.client;
        read_last_q <= order_pop;
        w_beat_q <= order_pop ? '0 : w_beat_q + 1'b1;
      end

      // responses
      bready_q  <= 1'b1;
      b_valid_q <= m_axi_bvalid && bready_q;
      if (b_known) begin
        err_acc_q[b_client] <= b_track_head.last ? 1'b0 : b_err_acc || b_error_q;
      end
      for (int client = 0; client < Clients; client++) begin
        rsp_credit_q[client] <= rsp_credit_q[client]
            + RspBits'(burst_take[client] && burst_last[client])
            - RspBits'(wr_rsp_valid[client] && wr_rsp_ready[client]);
      end
    end
  end

  // AXI outputs
  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_awid = IdBits'(aw_id_q);
  assign m_axi_awaddr = {aw_addr_q, OffsetBits'(0)};
  assign m_axi_awlen = 8'(aw_len_q);
  assign m_axi_wvalid = !prefetch_empty;
  assign m_axi_wdata = prefetch_head.data;
  assign m_axi_wstrb = prefetch_head.strb;
  assign m_axi_wlast = prefetch_head.last;
  assign m_axi_bready = bready_q;

  assign busy = |port_busy || aw_valid_q || outstanding_q != '0 || !order_empty || read_valid_q
      || !prefetch_empty || b_valid_q || !(&rsp_empty);

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awid
  ))
  else $error("kl_dma_wr: AW changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ))
  else $error("kl_dma_wr: W changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && m_axi_wready && !m_axi_wlast |=> m_axi_wvalid)
  else $error("kl_dma_wr: WVALID dropped inside a burst");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> {1'b0, m_axi_awaddr[11:0]} + (13'(m_axi_awlen) + 13'd1) * 13'(Bytes)
      <= 13'd4096)
  else $error("kl_dma_wr: write burst crosses 4 KB");

  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= OutBits'(MaxWrites))
  else $error("kl_dma_wr: %0d write bursts outstanding", outstanding_q);

  assert property (@(posedge clk) disable iff (!rst_n) b_valid_q |-> b_known)
  else $error("kl_dma_wr: B response with unknown ID %0d", b_id_q);

  for (genvar client = 0; client < Clients; client++) begin : g_client_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_rsp_valid[client] && !wr_rsp_ready[client]
        |=> wr_rsp_valid[client] && $stable(
        wr_rsp[client]
    ))
    else $error("kl_dma_wr: client %0d response changed before it was taken", client);

    assert property (@(posedge clk) disable iff (!rst_n) rsp_credit_q[client] <= RspBits'(RspDepth))
    else $error("kl_dma_wr: client %0d response credits out of range", client);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
