// Checks on the write half of the AXI4 manager, bound into every kl_dma_wr
module kl_dma_wr_props
  import kl_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter type req_t = kl_dma_req_t,
    localparam int unsigned AddrBits = Cfg.axi_addr_bits,
    localparam int unsigned DataBits = Cfg.axi_data_bits,
    localparam int unsigned IdBits = Cfg.axi_id_bits
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input req_t          [DMA_WR_CLIENTS-1:0]   wr_req,
    input logic          [DMA_WR_CLIENTS-1:0]   wr_req_valid,
    input logic          [DMA_WR_CLIENTS-1:0]   wr_req_ready,
    input logic          [DMA_WR_CLIENTS-1:0]   wr_data_last,
    input logic          [DMA_WR_CLIENTS-1:0]   wr_data_valid,
    input logic          [DMA_WR_CLIENTS-1:0]   wr_data_ready,
    input kl_dma_wrsp_t  [DMA_WR_CLIENTS-1:0]   wr_rsp,
    input logic          [DMA_WR_CLIENTS-1:0]   wr_rsp_valid,
    input logic          [DMA_WR_CLIENTS-1:0]   wr_rsp_ready,
    input logic          [        IdBits-1:0]   m_axi_awid,
    input logic          [      AddrBits-1:0]   m_axi_awaddr,
    input logic          [               7:0]   m_axi_awlen,
    input logic                                 m_axi_awvalid,
    input logic                                 m_axi_awready,
    input logic          [      DataBits-1:0]   m_axi_wdata,
    input logic          [    DataBits/8-1:0]   m_axi_wstrb,
    input logic                                 m_axi_wlast,
    input logic                                 m_axi_wvalid,
    input logic                                 m_axi_wready,
    input logic          [        IdBits-1:0]   m_axi_bid,
    input logic          [               1:0]   m_axi_bresp,
    input logic                                 m_axi_bvalid,
    input logic                                 m_axi_bready
);

  localparam int unsigned Clients = DMA_WR_CLIENTS;
  // Per-ID state has four entries, so an index taken from a 2-bit ID never leaves it
  localparam int unsigned Ids = 4;
  localparam int unsigned MaxWrites = Cfg.axi_max_writes;
  localparam int unsigned MaxBurst = Cfg.axi_max_burst;
  localparam int unsigned Bytes = DataBits / 8;
  localparam int unsigned OffsetBits = $clog2(Bytes);
  localparam int unsigned BeatAddrBits = AddrBits - OffsetBits;
  localparam int unsigned SizeBits = $bits(wr_req[0].len);
  localparam int unsigned SumBits = (SizeBits > OffsetBits ? SizeBits : OffsetBits) + 2;
  localparam int unsigned MaxBeats = (2 * (Bytes - 1) + (1 << SizeBits) - 1) / Bytes;
  localparam int unsigned CountBits = $clog2(MaxBeats + 1);
  localparam int unsigned LenBits = $clog2(MaxBurst);
  localparam int unsigned OutBits = $clog2(MaxWrites + 2);
  // Requests are tracked from their accept to their response, eight per client
  localparam int unsigned Entries = 8;
  localparam int unsigned EntryBits = 3;
  // W bursts are paired with AWs in order, and W runs at most a few bursts ahead
  localparam int unsigned Bursts = 2 * MaxWrites;
  localparam int unsigned BurstBits = $clog2(Bursts);
  // B follows AW per ID
  localparam int unsigned IdDepth = 2 * MaxWrites;
  localparam int unsigned IdPtrBits = $clog2(IdDepth);

  typedef logic [CountBits-1:0] count_t;
  typedef logic [EntryBits-1:0] entry_ptr_t;

  typedef struct packed {
    logic                    open;
    kl_job_t                 job;
    logic [BeatAddrBits-1:0] next;
    count_t                  left;
    count_t                  data_left;
    logic [OutBits-1:0]      unacked;
    logic                    err;
  } entry_t;

  typedef struct packed {
    logic [1:0]           client;
    logic [IdPtrBits-1:0] slot;
    logic [LenBits-1:0]   aw_last;
    logic [LenBits-1:0]   w_last;
  } pair_t;

  typedef struct packed {
    entry_ptr_t entry;
    logic       done;
  } id_burst_t;

  // events
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic [Clients-1:0] req_fire;
  logic [Clients-1:0] data_fire;
  logic [Clients-1:0] rsp_fire;
  logic [BeatAddrBits-1:0] aw_beat_addr;
  logic [1:0] aw_client;
  logic [1:0] b_client;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign req_fire = wr_req_valid & wr_req_ready;
  assign data_fire = wr_data_valid & wr_data_ready;
  assign rsp_fire = wr_rsp_valid & wr_rsp_ready;
  assign aw_beat_addr = m_axi_awaddr[AddrBits-1:OffsetBits];
  assign aw_client = m_axi_awid[1:0];
  assign b_client = m_axi_bid[1:0];

  // request entries per client, oldest at the accept pointer
  entry_t entry_q[Ids][Entries];
  entry_ptr_t accept_ptr_q[Ids];
  entry_ptr_t end_ptr_q[Ids];

  // W bursts against AWs in order
  pair_t pair_q[Bursts];
  logic [BurstBits:0] aw_seq_q;
  logic [BurstBits:0] w_seq_q;
  logic [BurstBits:0] w_lead;
  logic w_ahead;
  logic [LenBits:0] w_beat_q;
  logic [OutBits-1:0] outstanding_q;
  pair_t w_pair;
  logic w_len_ok;
  logic aw_len_ok;
  logic w_meets_aw;

  assign w_lead = w_seq_q - aw_seq_q;
  assign w_ahead = w_lead != '0 && !w_lead[BurstBits];
  assign w_pair = pair_q[w_seq_q[BurstBits-1:0]];
  assign w_len_ok = w_ahead || w_seq_q == aw_seq_q
      || (w_beat_q <= (LenBits + 1)'(w_pair.aw_last)
          && m_axi_wlast == (w_beat_q == (LenBits + 1)'(w_pair.aw_last)));
  assign w_meets_aw = w_fire && m_axi_wlast && w_seq_q == aw_seq_q;
  assign aw_len_ok = w_ahead ? m_axi_awlen == 8'(pair_q[aw_seq_q[BurstBits-1:0]].w_last)
      : !w_meets_aw || m_axi_awlen == 8'(w_beat_q);

  // bursts of each ID in AW order
  id_burst_t id_q[Ids][IdDepth];
  logic [IdPtrBits:0] id_write_q[Ids];
  logic [IdPtrBits:0] id_read_q[Ids];
  id_burst_t b_head;
  logic b_known;

  assign b_head = id_q[b_client][id_read_q[b_client][IdPtrBits-1:0]];
  assign b_known = m_axi_bid < IdBits'(Clients) && id_write_q[b_client] != id_read_q[b_client]
      && b_head.done;

  // the AW of a client continues its oldest request with beats left
  logic aw_match;
  entry_ptr_t aw_entry;

  always_comb begin
    logic searching;
    entry_t candidate;
    entry_ptr_t index;
    aw_match = 1'b0;
    aw_entry = '0;
    searching = m_axi_awid < IdBits'(Clients);
    for (int step = 0; step < Entries; step++) begin
      index = accept_ptr_q[aw_client] + EntryBits'(step);
      candidate = entry_q[aw_client][index];
      if (searching && candidate.open && candidate.left != '0) begin
        aw_match = aw_beat_addr == candidate.next && count_t'(m_axi_awlen) < candidate.left
            && m_axi_awlen < 8'(MaxBurst);
        aw_entry = index;
        searching = 1'b0;
      end
    end
  end

  // the client data belongs to the oldest request with beats still to come
  logic [Clients-1:0] data_known;
  logic [Clients-1:0] data_final;
  entry_ptr_t data_entry[Clients];

  always_comb begin
    for (int client = 0; client < Clients; client++) begin
      logic searching;
      entry_ptr_t index;
      data_known[client] = 1'b0;
      data_final[client] = 1'b0;
      data_entry[client] = '0;
      searching = 1'b1;
      for (int step = 0; step < Entries; step++) begin
        index = accept_ptr_q[client] + EntryBits'(step);
        if (searching && entry_q[client][index].open && entry_q[client][index].data_left != '0) begin
          data_known[client] = 1'b1;
          data_final[client] = entry_q[client][index].data_left == count_t'(1);
          data_entry[client] = index;
          searching = 1'b0;
        end
      end
    end
  end

  // the response of a client closes its oldest open request
  logic [Clients-1:0] rsp_ok;

  for (genvar client = 0; client < Clients; client++) begin : g_rsp
    entry_t head;

    assign head = entry_q[client][end_ptr_q[client]];
    assign rsp_ok[client] = head.open && head.left == '0 && head.unacked == '0
        && wr_rsp[client].job == head.job && wr_rsp[client].err == head.err;
  end

  logic [Clients-1:0] entry_free;

  for (genvar client = 0; client < Clients; client++) begin : g_free
    assign entry_free[client] = !entry_q[client][accept_ptr_q[client]].open;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_seq_q <= '0;
      w_seq_q <= '0;
      w_beat_q <= '0;
      outstanding_q <= '0;
      for (int index = 0; index < Bursts; index++) begin
        pair_q[index] <= '0;
      end
      for (int client = 0; client < Ids; client++) begin
        accept_ptr_q[client] <= '0;
        end_ptr_q[client] <= '0;
        id_write_q[client] <= '0;
        id_read_q[client] <= '0;
        for (int index = 0; index < Entries; index++) begin
          entry_q[client][index] <= '0;
        end
      end
    end else begin
      outstanding_q <= outstanding_q + OutBits'(aw_fire) - OutBits'(b_fire);

      // AW, done at once when its W burst went ahead
      if (aw_fire && m_axi_awid < IdBits'(Clients)) begin
        pair_q[aw_seq_q[BurstBits-1:0]].client <= aw_client;
        pair_q[aw_seq_q[BurstBits-1:0]].slot <= id_write_q[aw_client][IdPtrBits-1:0];
        pair_q[aw_seq_q[BurstBits-1:0]].aw_last <= LenBits'(m_axi_awlen);
        aw_seq_q <= aw_seq_q + 1'b1;
        id_q[aw_client][id_write_q[aw_client][IdPtrBits-1:0]] <= '{entry: aw_entry, done: w_ahead || w_meets_aw};
        id_write_q[aw_client] <= id_write_q[aw_client] + 1'b1;
        if (aw_match) begin
          entry_q[aw_client][aw_entry].next <= aw_beat_addr + BeatAddrBits'(m_axi_awlen) + 1'b1;
          entry_q[aw_client][aw_entry].left <= entry_q[aw_client][aw_entry].left
              - count_t'(m_axi_awlen) - 1'b1;
        end
      end

      // W, which completes its AW's burst when the AW came first
      if (w_fire) begin
        if (m_axi_wlast) begin
          pair_q[w_seq_q[BurstBits-1:0]].w_last <= LenBits'(w_beat_q);
          w_seq_q <= w_seq_q + 1'b1;
          w_beat_q <= '0;
          if (!w_ahead && w_seq_q != aw_seq_q) begin
            id_q[w_pair.client][w_pair.slot].done <= 1'b1;
          end
        end else begin
          w_beat_q <= w_beat_q + 1'b1;
        end
      end

      // B
      if (b_fire && b_known) begin
        id_read_q[b_client] <= id_read_q[b_client] + 1'b1;
        if (m_axi_bresp[1]) begin
          entry_q[b_client][b_head.entry].err <= 1'b1;
        end
      end

      // bursts waiting for B, counted per request
      for (int client = 0; client < Clients; client++) begin
        for (int index = 0; index < Entries; index++) begin
          entry_q[client][index].unacked <= entry_q[client][index].unacked
              + OutBits'(aw_fire && aw_match && aw_client == 2'(client) && aw_entry == EntryBits'(index))
              - OutBits'(b_fire && b_known && b_client == 2'(client) && b_head.entry == EntryBits'(index));
        end
      end

      for (int client = 0; client < Clients; client++) begin
        // data beats from the client
        if (data_fire[client] && data_known[client]) begin
          entry_q[client][data_entry[client]].data_left <=
              entry_q[client][data_entry[client]].data_left - 1'b1;
        end

        // responses
        if (rsp_fire[client]) begin
          entry_q[client][end_ptr_q[client]].open <= 1'b0;
          end_ptr_q[client] <= end_ptr_q[client] + 1'b1;
        end

        // new requests
        if (req_fire[client]) begin
          entry_q[client][accept_ptr_q[client]] <= '{
              open: 1'b1,
              job: wr_req[client].job,
              next: wr_req[client].addr[AddrBits-1:OffsetBits],
              left: count_t'((SumBits'(wr_req[client].addr[OffsetBits-1:0])
                  + SumBits'(wr_req[client].len) + SumBits'(Bytes - 1)) >> OffsetBits),
              data_left: count_t'((SumBits'(wr_req[client].len) + SumBits'(Bytes - 1))
                  >> OffsetBits),
              unacked: '0,
              err: 1'b0
          };
          accept_ptr_q[client] <= accept_ptr_q[client] + 1'b1;
        end
      end
    end
  end

  logic aw_in_page;
  assign aw_in_page = {1'b0, m_axi_awaddr[11:0]} + (13'(m_axi_awlen) + 13'd1) * 13'(Bytes) <= 13'd4096;

`ifdef FORMAL
  // values one cycle back
  logic aw_stall_q;
  logic w_stall_q;
  logic w_open_q;
  logic [IdBits-1:0] awid_q;
  logic [AddrBits-1:0] awaddr_q;
  logic [7:0] awlen_q;
  logic [DataBits-1:0] wdata_q;
  logic [DataBits/8-1:0] wstrb_q;
  logic wlast_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_stall_q <= 1'b0;
      w_stall_q <= 1'b0;
      w_open_q <= 1'b0;
    end else begin
      aw_stall_q <= m_axi_awvalid && !m_axi_awready;
      w_stall_q <= m_axi_wvalid && !m_axi_wready;
      w_open_q <= m_axi_wvalid && m_axi_wready && !m_axi_wlast;
    end
  end

  always_ff @(posedge clk) begin
    awid_q <= m_axi_awid;
    awaddr_q <= m_axi_awaddr;
    awlen_q <= m_axi_awlen;
    wdata_q <= m_axi_wdata;
    wstrb_q <= m_axi_wstrb;
    wlast_q <= m_axi_wlast;
  end

  // memory: a B only for a burst whose AW and last W beat have both been accepted
  env_b: assume property (@(posedge clk) disable iff (!rst_n) !m_axi_bvalid || b_known);

  // clients: at least one byte, data only for a request, last on its final beat
  for (genvar client = 0; client < Clients; client++) begin : g_env
    env_req_len: assume property (@(posedge clk) disable iff (!rst_n)
        !wr_req_valid[client] || wr_req[client].len != '0);
    env_data: assume property (@(posedge clk) disable iff (!rst_n)
        !wr_data_valid[client] || (data_known[client] && wr_data_last[client] == data_final[client]));
  end

  wr_outstanding: assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= OutBits'(MaxWrites));
  wr_burst_shape: assert property (@(posedge clk) disable iff (!rst_n)
      !m_axi_awvalid || (m_axi_awlen < 8'(MaxBurst) && aw_in_page));
  wr_aw_stable: assert property (@(posedge clk) disable iff (!rst_n)
      !aw_stall_q || (m_axi_awvalid && m_axi_awid == awid_q && m_axi_awaddr == awaddr_q
                      && m_axi_awlen == awlen_q));
  wr_w_stable: assert property (@(posedge clk) disable iff (!rst_n)
      !w_stall_q || (m_axi_wvalid && m_axi_wdata == wdata_q && m_axi_wstrb == wstrb_q
                     && m_axi_wlast == wlast_q));
  wr_w_burst: assert property (@(posedge clk) disable iff (!rst_n) !w_open_q || m_axi_wvalid);
  wr_w_len: assert property (@(posedge clk) disable iff (!rst_n)
      (!m_axi_wvalid || w_len_ok) && (!aw_fire || aw_len_ok));
  wr_bready: assert property (@(posedge clk) disable iff (!rst_n) !m_axi_bvalid || m_axi_bready);
  wr_aw_order: assert property (@(posedge clk) disable iff (!rst_n) !aw_fire || aw_match);
  wr_capacity: assert property (@(posedge clk) disable iff (!rst_n) !(|(req_fire & ~entry_free)));
  for (genvar client = 0; client < Clients; client++) begin : g_rsp_check
    wr_response: assert property (@(posedge clk) disable iff (!rst_n) !rsp_fire[client] || rsp_ok[client]);
  end
`else
  /* verilator lint_off SYNCASYNCNET */
  env_b: assume property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> b_known)
  else $error("kl_dma_wr_props: B of ID %0d without a finished burst", m_axi_bid);

  for (genvar client = 0; client < Clients; client++) begin : g_env
    env_data: assume property (@(posedge clk) disable iff (!rst_n)
        wr_data_valid[client] |-> data_known[client] && wr_data_last[client] == data_final[client])
    else $error("kl_dma_wr_props: client %0d data beat out of place", client);
  end

  wr_outstanding: assert property (@(posedge clk) disable iff (!rst_n)
      aw_fire |-> outstanding_q < OutBits'(MaxWrites) || b_fire)
  else $error("kl_dma_wr_props: AW accepted with %0d bursts in flight", outstanding_q);

  wr_burst_shape: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen < 8'(MaxBurst) && aw_in_page)
  else $error("kl_dma_wr_props: AW of %0d beats at %h", m_axi_awlen + 1, m_axi_awaddr);

  wr_aw_stable: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awid)
      && $stable(m_axi_awaddr) && $stable(m_axi_awlen))
  else $error("kl_dma_wr_props: AW changed while it waited");

  wr_w_stable: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata)
      && $stable(m_axi_wstrb) && $stable(m_axi_wlast))
  else $error("kl_dma_wr_props: W changed while it waited");

  wr_w_burst: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && m_axi_wready && !m_axi_wlast |=> m_axi_wvalid)
  else $error("kl_dma_wr_props: WVALID dropped inside a burst");

  wr_w_len: assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_wvalid |-> w_len_ok) and (aw_fire |-> aw_len_ok))
  else $error("kl_dma_wr_props: W burst length differs from its AW");

  wr_bready: assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> m_axi_bready)
  else $error("kl_dma_wr_props: BREADY low while BVALID");

  wr_aw_order: assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> aw_match)
  else $error("kl_dma_wr_props: AW %h of ID %0d does not continue a request of that client",
              m_axi_awaddr, m_axi_awid);

  wr_capacity: assert property (@(posedge clk) disable iff (!rst_n) |req_fire |-> &(entry_free | ~req_fire))
  else $error("kl_dma_wr_props: more requests open than the checks can follow");

  for (genvar client = 0; client < Clients; client++) begin : g_rsp_check
    wr_response: assert property (@(posedge clk) disable iff (!rst_n) rsp_fire[client] |-> rsp_ok[client])
    else $error("kl_dma_wr_props: client %0d response out of place", client);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

// the proof harnesses bind their own copy with their narrow request type
`ifndef FORMAL
bind kl_dma_wr kl_dma_wr_props #(.Cfg(Cfg)) u_props (
    .wr_data_last ({wr_data[2].last, wr_data[1].last, wr_data[0].last}),
    .*
);
`endif
