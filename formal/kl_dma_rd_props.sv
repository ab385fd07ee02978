// Checks on the read half of the AXI4 manager, bound into every kl_dma_rd
module kl_dma_rd_props
  import kl_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter type req_t = kl_dma_req_t,
    parameter type rdata_t = kl_dma_rdata_t,
    localparam int unsigned AddrBits = Cfg.axi_addr_bits,
    localparam int unsigned IdBits = Cfg.axi_id_bits
) (
    input logic                               clk,
    input logic                               rst_n,
    input req_t          [DMA_RD_CLIENTS-1:0] rd_req,
    input logic          [DMA_RD_CLIENTS-1:0] rd_req_valid,
    input logic          [DMA_RD_CLIENTS-1:0] rd_req_ready,
    input rdata_t        [DMA_RD_CLIENTS-1:0] rd_data,
    input logic          [DMA_RD_CLIENTS-1:0] rd_data_valid,
    input logic          [DMA_RD_CLIENTS-1:0] rd_data_ready,
    /* verilator lint_off SYMRSVDWORD */
    input kl_abort_t                          abort,
    /* verilator lint_on SYMRSVDWORD */
    input logic          [        IdBits-1:0] m_axi_arid,
    input logic          [      AddrBits-1:0] m_axi_araddr,
    input logic          [               7:0] m_axi_arlen,
    input logic                               m_axi_arvalid,
    input logic                               m_axi_arready,
    input logic          [        IdBits-1:0] m_axi_rid,
    input logic          [               1:0] m_axi_rresp,
    input logic                               m_axi_rlast,
    input logic                               m_axi_rvalid,
    input logic                               m_axi_rready
);

  localparam int unsigned Clients = DMA_RD_CLIENTS;
  // Per-ID state has four entries, so an index taken from a 2-bit ID never leaves it
  localparam int unsigned Ids = 4;
  localparam int unsigned MaxReads = Cfg.axi_max_reads;
  localparam int unsigned MaxBurst = Cfg.axi_max_burst;
  localparam int unsigned Bytes = Cfg.axi_data_bits / 8;
  localparam int unsigned OffsetBits = $clog2(Bytes);
  localparam int unsigned BeatAddrBits = AddrBits - OffsetBits;
  localparam int unsigned SizeBits = $bits(rd_req[0].len);
  localparam int unsigned SumBits = (SizeBits > OffsetBits ? SizeBits : OffsetBits) + 2;
  localparam int unsigned MaxBeats = (2 * (Bytes - 1) + (1 << SizeBits) - 1) / Bytes;
  localparam int unsigned CountBits = $clog2(MaxBeats + 1);
  localparam int unsigned LenBits = $clog2(MaxBurst);
  localparam int unsigned BurstPtrBits = $clog2(MaxReads);
  localparam int unsigned OutBits = $clog2(MaxReads + 2);
  // Requests are tracked from their accept to the last burst and the last beat, eight per client
  localparam int unsigned Entries = 8;
  localparam int unsigned EntryBits = 3;

  typedef logic [CountBits-1:0] count_t;
  typedef logic [EntryBits-1:0] entry_ptr_t;

  typedef struct packed {
    logic                    issue_open;
    logic                    data_open;
    logic                    hit;
    kl_job_t                 job;
    logic [BeatAddrBits-1:0] next;
    count_t                  left;
    count_t                  out_beats;
    count_t                  delivered;
    logic [OffsetBits:0]     tail;
  } entry_t;

  // AXI events
  logic ar_fire;
  logic r_fire;
  logic [Clients-1:0] req_fire;
  logic [Clients-1:0] data_fire;
  logic [BeatAddrBits-1:0] ar_beat_addr;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign req_fire = rd_req_valid & rd_req_ready;
  assign data_fire = rd_data_valid & rd_data_ready;
  assign ar_beat_addr = m_axi_araddr[AddrBits-1:OffsetBits];

  // bursts in flight, and per ID in issue order
  logic [OutBits-1:0] outstanding_q;
  logic [LenBits-1:0] burst_last_q[Ids][MaxReads];
  logic [BurstPtrBits:0] burst_write_q[Ids];
  logic [BurstPtrBits:0] burst_read_q[Ids];
  logic [LenBits-1:0] r_beat_q[Ids];
  logic [Clients-1:0] id_open;
  logic r_id_ok;
  logic [LenBits-1:0] r_last_beat;
  logic [IdBits-1:0] r_client;

  for (genvar client = 0; client < Clients; client++) begin : g_id_open
    assign id_open[client] = burst_write_q[client] != burst_read_q[client];
  end

  assign r_id_ok = m_axi_rid < IdBits'(Clients) && id_open[m_axi_rid[1:0]];
  assign r_client = m_axi_rid < IdBits'(Clients) ? m_axi_rid : '0;
  assign r_last_beat = burst_last_q[r_client[1:0]][burst_read_q[r_client[1:0]][BurstPtrBits-1:0]];

  // request entries per client
  entry_t entry_q[Ids][Entries];
  entry_ptr_t accept_ptr_q[Ids];
  entry_ptr_t end_ptr_q[Ids];
  logic [3:0] ar_wait_q;

  // The AR of a client continues the oldest request that is still being issued. After
  // an abort or an error response a request may stop early, and an AR that continues
  // it cannot then be told from one that starts the next request, so the order is only
  // checked on traces without either. The search starts at the accept pointer, which
  // points at the oldest entry.
  logic faults_seen_q;
  logic ar_match;
  entry_ptr_t ar_entry;
  logic [1:0] ar_client;

  assign ar_client = m_axi_arid[1:0];

  always_comb begin
    logic searching;
    entry_t candidate;
    entry_ptr_t index;
    ar_match = 1'b0;
    ar_entry = '0;
    searching = m_axi_arid < IdBits'(Clients);
    for (int step = 0; step < Entries; step++) begin
      index = accept_ptr_q[ar_client] + EntryBits'(step);
      candidate = entry_q[ar_client][index];
      if (searching && candidate.issue_open) begin
        ar_match = ar_beat_addr == candidate.next && count_t'(m_axi_arlen) < candidate.left
            && m_axi_arlen < 8'(MaxBurst);
        ar_entry = index;
        searching = 1'b0;
      end
    end
  end

  // the beat a client takes belongs to its oldest open request
  entry_t data_entry[Clients];
  logic [Clients-1:0] data_ok;
  logic [Clients-1:0] data_end;

  for (genvar client = 0; client < Clients; client++) begin : g_data
    logic final_beat;

    assign data_entry[client] = entry_q[client][end_ptr_q[client]];
    assign final_beat = data_entry[client].delivered + 1'b1 == data_entry[client].out_beats;
    assign data_end[client] = rd_data[client].last;
    assign data_ok[client] = data_entry[client].data_open && rd_data[client].job == data_entry[client].job
        && (rd_data[client].err ? data_entry[client].hit && rd_data[client].last
            : data_entry[client].delivered < data_entry[client].out_beats
              && rd_data[client].last == final_beat
              && rd_data[client].count == (final_beat ? data_entry[client].tail
                                           : (OffsetBits + 1)'(Bytes)));
  end

  // a new request needs a tracking entry with nothing left of the one before
  logic [Clients-1:0] entry_free;

  for (genvar client = 0; client < Clients; client++) begin : g_free
    assign entry_free[client] = !entry_q[client][accept_ptr_q[client]].data_open
        && (!entry_q[client][accept_ptr_q[client]].issue_open || faults_seen_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      ar_wait_q <= '0;
      faults_seen_q <= 1'b0;
      for (int client = 0; client < Ids; client++) begin
        burst_write_q[client] <= '0;
        burst_read_q[client] <= '0;
        r_beat_q[client] <= '0;
        accept_ptr_q[client] <= '0;
        end_ptr_q[client] <= '0;
        for (int index = 0; index < Entries; index++) begin
          entry_q[client][index] <= '0;
        end
      end
    end else begin
      outstanding_q <= outstanding_q + OutBits'(ar_fire) - OutBits'(r_fire && m_axi_rlast);
      ar_wait_q <= m_axi_arvalid && !m_axi_arready ? ar_wait_q + 1'b1 : '0;

      // aborts and error responses mark the request, or with an error every open request
      // of that client, because after a fault the bursts cannot be told apart
      if (abort.valid || (r_fire && m_axi_rresp[1])) begin
        faults_seen_q <= 1'b1;
      end
      if (abort.valid) begin
        for (int client = 0; client < Clients; client++) begin
          for (int index = 0; index < Entries; index++) begin
            if ((entry_q[client][index].issue_open || entry_q[client][index].data_open)
                && entry_q[client][index].job == abort.job) begin
              entry_q[client][index].hit <= 1'b1;
            end
          end
        end
      end
      if (r_fire && r_id_ok && m_axi_rresp[1]) begin
        for (int index = 0; index < Entries; index++) begin
          if (entry_q[r_client[1:0]][index].data_open) begin
            entry_q[r_client[1:0]][index].hit <= 1'b1;
          end
        end
      end

      // R beats
      if (r_fire && r_id_ok) begin
        if (m_axi_rlast) begin
          r_beat_q[r_client[1:0]] <= '0;
          burst_read_q[r_client[1:0]] <= burst_read_q[r_client[1:0]] + 1'b1;
        end else begin
          r_beat_q[r_client[1:0]] <= r_beat_q[r_client[1:0]] + 1'b1;
        end
      end

      // AR bursts
      if (ar_fire && m_axi_arid < IdBits'(Clients)) begin
        burst_last_q[ar_client][burst_write_q[ar_client][BurstPtrBits-1:0]] <= LenBits'(m_axi_arlen);
        burst_write_q[ar_client] <= burst_write_q[ar_client] + 1'b1;
        if (ar_match) begin
          entry_q[ar_client][ar_entry].next <= ar_beat_addr + BeatAddrBits'(m_axi_arlen) + 1'b1;
          entry_q[ar_client][ar_entry].left <= entry_q[ar_client][ar_entry].left - count_t'(m_axi_arlen) - 1'b1;
          if (entry_q[ar_client][ar_entry].left == count_t'(m_axi_arlen) + 1'b1) begin
            entry_q[ar_client][ar_entry].issue_open <= 1'b0;
          end
        end
      end

      for (int client = 0; client < Clients; client++) begin
        // beats to the client
        if (data_fire[client]) begin
          entry_q[client][end_ptr_q[client]].delivered <= data_entry[client].delivered + 1'b1;
          if (data_end[client]) begin
            entry_q[client][end_ptr_q[client]].data_open <= 1'b0;
            end_ptr_q[client] <= end_ptr_q[client] + 1'b1;
          end
        end

        // new requests
        if (req_fire[client]) begin
          entry_q[client][accept_ptr_q[client]] <= '{
              issue_open: 1'b1,
              data_open: 1'b1,
              hit: 1'b0,
              job: rd_req[client].job,
              next: rd_req[client].addr[AddrBits-1:OffsetBits],
              left: count_t'((SumBits'(rd_req[client].addr[OffsetBits-1:0])
                  + SumBits'(rd_req[client].len) + SumBits'(Bytes - 1)) >> OffsetBits),
              out_beats: count_t'((SumBits'(rd_req[client].len) + SumBits'(Bytes - 1))
                  >> OffsetBits),
              delivered: '0,
              tail: {1'b0, rd_req[client].len[OffsetBits-1:0] - 1'b1} + 1'b1
          };
          accept_ptr_q[client] <= accept_ptr_q[client] + 1'b1;
        end
      end
    end
  end

  logic ar_in_page;
  assign ar_in_page = {1'b0, m_axi_araddr[11:0]} + (13'(m_axi_arlen) + 13'd1) * 13'(Bytes) <= 13'd4096;

`ifdef FORMAL
  // values one cycle back
  logic ar_stall_q;
  logic [IdBits-1:0] arid_q;
  logic [AddrBits-1:0] araddr_q;
  logic [7:0] arlen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_stall_q <= 1'b0;
    end else begin
      ar_stall_q <= m_axi_arvalid && !m_axi_arready;
    end
  end

  always_ff @(posedge clk) begin
    arid_q <= m_axi_arid;
    araddr_q <= m_axi_araddr;
    arlen_q <= m_axi_arlen;
  end

  // memory: R beats only for bursts in flight, with RLAST on the burst's last beat, and
  // every AR accepted within 8 cycles
  env_r_burst: assume property (@(posedge clk) disable iff (!rst_n)
      !m_axi_rvalid || (r_id_ok && m_axi_rlast == (r_beat_q[r_client[1:0]] == r_last_beat)));
  env_ar_wait: assume property (@(posedge clk) disable iff (!rst_n) ar_wait_q < 4'd8);

  // clients ask for at least one byte
  for (genvar client = 0; client < Clients; client++) begin : g_req
    env_req_len: assume property (@(posedge clk) disable iff (!rst_n)
        !rd_req_valid[client] || rd_req[client].len != '0);
  end

  rd_outstanding: assert property (@(posedge clk) disable iff (!rst_n)
      outstanding_q <= OutBits'(MaxReads));
  rd_burst_shape: assert property (@(posedge clk) disable iff (!rst_n)
      !m_axi_arvalid || (m_axi_arlen < 8'(MaxBurst) && ar_in_page));
  rd_ar_stable: assert property (@(posedge clk) disable iff (!rst_n)
      !ar_stall_q || (m_axi_arvalid && m_axi_arid == arid_q && m_axi_araddr == araddr_q
                      && m_axi_arlen == arlen_q));
  rd_rready: assert property (@(posedge clk) disable iff (!rst_n) !m_axi_rvalid || m_axi_rready);
  rd_ar_order: assert property (@(posedge clk) disable iff (!rst_n) !ar_fire || faults_seen_q || ar_match);
  rd_capacity: assert property (@(posedge clk) disable iff (!rst_n) !(|(req_fire & ~entry_free)));
  for (genvar client = 0; client < Clients; client++) begin : g_stream
    rd_stream: assert property (@(posedge clk) disable iff (!rst_n) !data_fire[client] || data_ok[client]);
  end
`else
  /* verilator lint_off SYNCASYNCNET */
  env_r_burst: assume property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid |-> r_id_ok && m_axi_rlast == (r_beat_q[r_client[1:0]] == r_last_beat))
  else $error("kl_dma_rd_props: R beat of ID %0d outside a burst in flight", m_axi_rid);

  rd_outstanding: assert property (@(posedge clk) disable iff (!rst_n)
      ar_fire |-> outstanding_q < OutBits'(MaxReads) || r_fire && m_axi_rlast)
  else $error("kl_dma_rd_props: AR accepted with %0d bursts in flight", outstanding_q);

  rd_burst_shape: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen < 8'(MaxBurst) && ar_in_page)
  else $error("kl_dma_rd_props: AR of %0d beats at %h", m_axi_arlen + 1, m_axi_araddr);

  rd_ar_stable: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_arid)
      && $stable(m_axi_araddr) && $stable(m_axi_arlen))
  else $error("kl_dma_rd_props: AR changed while it waited");

  rd_rready: assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> m_axi_rready)
  else $error("kl_dma_rd_props: RREADY low while RVALID");

  rd_ar_order: assert property (@(posedge clk) disable iff (!rst_n) ar_fire && !faults_seen_q |-> ar_match)
  else $error("kl_dma_rd_props: AR %h of ID %0d does not continue a request of that client",
              m_axi_araddr, m_axi_arid);

  rd_capacity: assert property (@(posedge clk) disable iff (!rst_n) |req_fire |-> &(entry_free | ~req_fire))
  else $error("kl_dma_rd_props: more requests open than the checks can follow");

  for (genvar client = 0; client < Clients; client++) begin : g_stream
    rd_stream: assert property (@(posedge clk) disable iff (!rst_n) data_fire[client] |-> data_ok[client])
    else $error("kl_dma_rd_props: client %0d beat out of place in its stream", client);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

// the proof harnesses bind their own copy with their narrow request and data types
`ifndef FORMAL
bind kl_dma_rd kl_dma_rd_props #(.Cfg(Cfg)) u_props (.*);
`endif
