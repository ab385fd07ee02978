// Read half of the AXI4 manager. Every read burst gets a receive slot when its
// address is issued, so RREADY never waits on a client. A drain stage walks each
// client's slots in issue order and shifts the beats to the request's byte
// offset. After an error response or an abort we stop issuing for the request,
// end its stream with one err beat and drop the rest of its beats.
module kl_dma_rd
  import kl_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter type req_t = kl_dma_req_t,
    parameter type rdata_t = kl_dma_rdata_t,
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
    /* verilator lint_off SYMRSVDWORD */  // abort is the pipeline's name for the signal
    input  kl_abort_t                      abort,
    /* verilator lint_on SYMRSVDWORD */
    output logic                           busy,
    output logic      [        IdBits-1:0] m_axi_arid,
    output logic      [      AddrBits-1:0] m_axi_araddr,
    output logic      [               7:0] m_axi_arlen,
    output logic                           m_axi_arvalid,
    input  logic                           m_axi_arready,
    input  logic      [        IdBits-1:0] m_axi_rid,
    input  logic      [      DataBits-1:0] m_axi_rdata,
    input  logic      [               1:0] m_axi_rresp,
    input  logic                           m_axi_rlast,
    input  logic                           m_axi_rvalid,
    output logic                           m_axi_rready
);

  localparam int unsigned Clients = DMA_RD_CLIENTS;
  localparam int unsigned ClientBits = $clog2(Clients);
  localparam int unsigned Slots = Cfg.axi_max_reads;
  localparam int unsigned SlotBits = $clog2(Slots);
  localparam int unsigned MaxBurst = Cfg.axi_max_burst;
  localparam int unsigned BeatBits = $clog2(MaxBurst);
  localparam int unsigned Bytes = DataBits / 8;
  localparam int unsigned OffsetBits = $clog2(Bytes);
  localparam int unsigned BeatAddrBits = AddrBits - OffsetBits;
  localparam int unsigned LenBits = DMA_LEN_BITS;
  localparam int unsigned CountBits = LenBits - OffsetBits + 1;
  localparam int unsigned OutDepth = 3;
  localparam int unsigned LowBlockBits = 8;
  localparam int unsigned BlockBits = BeatAddrBits - BeatBits;
  localparam int unsigned HighBits = BlockBits - LowBlockBits;
  localparam int unsigned MidBits = HighBits / 2;
  localparam int unsigned TopBits = HighBits - MidBits;
  localparam int unsigned OutCountBits = $clog2(OutDepth + 1);

  typedef logic [ClientBits-1:0] client_t;
  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [BeatBits:0] burst_t;

  typedef struct packed {
    logic                  valid;
    logic                  err;
    kl_job_t               job;
    logic [OffsetBits-1:0] offset;
    count_t                axi_beats;
    count_t                out_beats;
    logic [OffsetBits:0]   tail;
  } entry_t;

  typedef enum logic [1:0] {
    OP_READ,
    OP_FLUSH,
    OP_ERR
  } op_kind_t;

  if ((1 << SlotBits) != Slots) begin : g_slots_check
    $error("kl_dma_rd: axi_max_reads must be a power of two");
  end

  if (MaxBurst * Bytes > 4096 || (1 << BeatBits) != MaxBurst) begin : g_burst_check
    $error("kl_dma_rd: a burst must be a power of two beats within 4 KB");
  end

  // request table, two entries per client selected by a sequence bit
  entry_t entry_q[Clients][2];

  // issue state per client
  logic [Clients-1:0] issue_active_q;
  logic [Clients-1:0] issue_seq_q;
  logic [BeatAddrBits-1:0] issue_addr_q[Clients];
  logic [MidBits-1:0] issue_mid_plus_q[Clients];
  logic [TopBits-1:0] issue_top_plus_q[Clients];
  logic [Clients-1:0] issue_mid_ones_q;
  logic [Clients-1:0] issue_fresh_q;
  count_t issue_left_q[Clients];

  // receive slots and the per-client order of their bursts
  logic [Slots-1:0] slot_used_q;
  logic [Slots-1:0] slot_seq_q;
  logic [BeatBits-1:0] slot_last_q[Slots];
  burst_t slot_received_q[Slots];
  slot_t order_q[Clients][Slots];
  logic [SlotBits:0] order_write_q[Clients];
  logic [SlotBits:0] order_receive_q[Clients];
  logic [SlotBits:0] order_drain_q[Clients];

  // drain state per client
  logic [Clients-1:0] drain_seq_q;
  logic [Clients-1:0] err_sent_q;
  logic [BeatBits-1:0] drain_beat_q[Clients];
  count_t axi_done_q[Clients];
  count_t out_done_q[Clients];

  // AR register
  logic ar_valid_q;
  client_t ar_id_q;
  logic [BeatAddrBits-1:0] ar_addr_q;
  logic [BeatBits-1:0] ar_len_q;
  client_t ar_last_q;

  // R input register
  logic rready_q;
  logic r_valid_q;
  logic [IdBits-1:0] r_id_q;
  logic [DataBits-1:0] r_data_q;
  logic r_error_q;
  logic r_last_q;

  // drain pipeline
  client_t drain_last_q;
  logic op_valid_q;
  client_t op_client_q;
  op_kind_t op_kind_q;
  logic op_produce_q;
  logic op_final_q;
  logic [OffsetBits:0] op_count_q;
  logic [OffsetBits-1:0] op_offset_q;
  kl_job_t op_job_q;
  logic [DataBits-1:0] held_q[Clients];
  logic [DataBits-1:0] ram_data;

  // request intake
  logic [Clients-1:0] req_fire;
  entry_t new_entry[Clients];

  for (genvar client = 0; client < Clients; client++) begin : g_intake
    logic [OffsetBits-1:0] offset;
    logic [LenBits:0] span;
    logic [LenBits:0] padded;

    assign offset = rd_req[client].addr[OffsetBits-1:0];
    assign span = (LenBits + 1)'(offset) + (LenBits + 1)'(rd_req[client].len) + (LenBits + 1)'(Bytes - 1);
    assign padded = (LenBits + 1)'(rd_req[client].len) + (LenBits + 1)'(Bytes - 1);

    assign rd_req_ready[client] = !issue_active_q[client]
        && !entry_q[client][issue_seq_q[client]].valid;
    assign req_fire[client] = rd_req_valid[client] && rd_req_ready[client];

    always_comb begin
      new_entry[client].valid = 1'b1;
      new_entry[client].err = 1'b0;
      new_entry[client].job = rd_req[client].job;
      new_entry[client].offset = offset;
      new_entry[client].axi_beats = count_t'(span >> OffsetBits);
      new_entry[client].out_beats = count_t'(padded >> OffsetBits);
      new_entry[client].tail = {1'b0, rd_req[client].len[OffsetBits-1:0] - 1'b1} + 1'b1;
    end
  end

  // next burst of every client, cut at the MaxBurst boundary so it never crosses 4 KB
  burst_t burst_beats[Clients];
  logic [Clients-1:0] burst_ready;
  logic [Clients-1:0] burst_fits;
  count_t next_left[Clients];
  logic [BeatAddrBits-1:0] next_addr[Clients];
  logic [Clients-1:0] next_block;

  for (genvar client = 0; client < Clients; client++) begin : g_burst
    burst_t to_boundary;

    assign to_boundary = burst_t'(MaxBurst) - burst_t'(issue_addr_q[client][BeatBits-1:0]);
    assign burst_fits[client] = issue_left_q[client] <= count_t'(to_boundary);
    assign burst_beats[client] = burst_fits[client] ? burst_t'(issue_left_q[client]) : to_boundary;
    assign burst_ready[client] = issue_active_q[client] && !issue_fresh_q[client]
        && !entry_q[client][issue_seq_q[client]].err;

    // each client adds its own burst, so the arbiter only enables the update
    assign next_left[client] = issue_left_q[client] - count_t'(burst_beats[client]);
    // A burst that reaches the block end moves to the next block. Only the low 8 bits of
    // the block number are counted here. The high part plus one is kept in registers, so
    // no long carry follows the arbiter. They lag a change of the high part by a cycle,
    // and the next carry into it is 256 blocks away.
    logic [BlockBits-1:0] block;
    logic [MidBits-1:0] mid;
    logic [TopBits-1:0] top;
    logic low_ones;
    logic [BlockBits-1:0] block_next;

    assign block = issue_addr_q[client][BeatAddrBits-1:BeatBits];
    assign {top, mid} = block[BlockBits-1:LowBlockBits];
    assign low_ones = &block[LowBlockBits-1:0];
    assign block_next = {
      low_ones && issue_mid_ones_q[client] ? issue_top_plus_q[client] : top,
      low_ones ? issue_mid_plus_q[client] : mid,
      block[LowBlockBits-1:0] + 1'b1
    };
    assign next_block[client] = burst_beats[client] == to_boundary;
    assign next_addr[client] = {
      next_block[client] ? block_next : block,
      issue_addr_q[client][BeatBits-1:0] + BeatBits'(burst_beats[client])
    };
  end

  // address arbitration
  logic ar_free;
  logic ar_grant;
  client_t ar_winner;
  slot_t free_slot;
  logic any_free;

  always_comb begin
    free_slot = '0;
    any_free  = 1'b0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (!slot_used_q[slot] && !any_free) begin
        free_slot = slot_t'(slot);
        any_free  = 1'b1;
      end
    end
  end

  assign ar_free  = !ar_valid_q || m_axi_arready;
  assign ar_grant = ar_free && any_free && |burst_ready;

  kl_dma_pick #(
      .Cfg    (Cfg),
      .Clients(Clients)
  ) u_ar_pick (
      .request(burst_ready),
      .last   (ar_last_q),
      .winner (ar_winner)
  );

  // the winner's burst
  logic [BeatAddrBits-1:0] ar_issue_addr;
  burst_t ar_beats;
  logic ar_seq;
  logic [SlotBits:0] ar_order_write;

  always_comb begin
    ar_issue_addr  = '0;
    ar_beats       = '0;
    ar_seq         = 1'b0;
    ar_order_write = '0;
    for (int client = 0; client < Clients; client++) begin
      if (ar_winner == client_t'(client)) begin
        ar_issue_addr  = issue_addr_q[client];
        ar_beats       = burst_beats[client];
        ar_seq         = issue_seq_q[client];
        ar_order_write = order_write_q[client];
      end
    end
  end

  // R beats into their slots
  logic r_known;
  client_t r_client;
  slot_t r_slot;
  logic [BeatBits-1:0] r_beat;
  logic r_error;

  logic [SlotBits:0] r_receive;
  logic [SlotBits:0] r_write;

  assign r_client = (r_id_q < IdBits'(Clients)) ? client_t'(r_id_q) : '0;

  // Per-client state is picked by comparing against every client instead of an index,
  // because a client number of ClientBits could point past the last client.
  always_comb begin
    r_receive = '0;
    r_write   = '0;
    r_slot    = '0;
    for (int client = 0; client < Clients; client++) begin
      if (r_client == client_t'(client)) begin
        r_receive = order_receive_q[client];
        r_write   = order_write_q[client];
        r_slot    = order_q[client][order_receive_q[client][SlotBits-1:0]];
      end
    end
  end

  assign r_known = r_valid_q && r_id_q < IdBits'(Clients) && r_receive != r_write;
  assign r_beat  = slot_received_q[r_slot][BeatBits-1:0];
  assign r_error = r_error_q;

  // EXOKAY counts as OKAY
  logic unused_resp;
  assign unused_resp = m_axi_rresp[0];

  // drain decisions
  entry_t drain_entry[Clients];
  slot_t head_slot[Clients];
  logic [Clients-1:0] has_slot;
  logic [Clients-1:0] head_mine;
  logic [Clients-1:0] head_full;
  logic [Clients-1:0] want_read;
  logic [Clients-1:0] want_flush;
  logic [Clients-1:0] want_err;
  logic [Clients-1:0] op_request;
  logic [Clients-1:0] discard_pop;
  logic [Clients-1:0] discard_end;
  logic [OutCountBits-1:0] out_count[Clients];
  logic [Clients-1:0] out_empty;

  for (genvar client = 0; client < Clients; client++) begin : g_drain
    logic normal;
    logic beat_here;
    logic room;
    logic in_flight;
    logic [1:0] axi_more;
    logic [1:0] axi_all;

    assign drain_entry[client] = entry_q[client][drain_seq_q[client]];
    assign head_slot[client] = order_q[client][order_drain_q[client][SlotBits-1:0]];
    assign has_slot[client] = order_drain_q[client] != order_write_q[client];
    assign beat_here = has_slot[client]
        && slot_received_q[head_slot[client]] > burst_t'(drain_beat_q[client]);
    assign head_mine[client] = has_slot[client]
        && slot_seq_q[head_slot[client]] == drain_seq_q[client];
    assign head_full[client] = slot_received_q[head_slot[client]]
        == burst_t'(slot_last_q[head_slot[client]]) + 1'b1;

    assign in_flight = op_valid_q && op_client_q == client_t'(client);
    assign room = {1'b0, out_count[client]} + (OutCountBits + 1)'(in_flight)
        < (OutCountBits + 1)'(OutDepth);

    // Both entries are compared and the sequence bit picks a result, because that bit
    // fans out to the whole entry and comes late.
    for (genvar seq = 0; seq < 2; seq++) begin : g_seq
      assign axi_more[seq] = axi_done_q[client] < entry_q[client][seq].axi_beats;
      assign axi_all[seq]  = axi_done_q[client] == entry_q[client][seq].axi_beats;
    end

    assign normal = drain_entry[client].valid && !drain_entry[client].err && !err_sent_q[client];
    assign want_read[client] = normal && axi_more[drain_seq_q[client]] && beat_here;
    assign want_flush[client] = normal && axi_all[drain_seq_q[client]];
    assign want_err[client] = drain_entry[client].valid && drain_entry[client].err
        && !err_sent_q[client];
    assign op_request[client] = room && (want_read[client] || want_flush[client]
        || want_err[client]);

    // after the err beat, free the request's slots as their beats have all arrived
    assign discard_pop[client] = drain_entry[client].valid && err_sent_q[client]
        && head_mine[client] && head_full[client];
    assign discard_end[client] = drain_entry[client].valid && err_sent_q[client]
        && !head_mine[client]
        && !(issue_active_q[client] && issue_seq_q[client] == drain_seq_q[client]);
  end

  // drain arbitration; each client works out its own operation, so the winner only
  // enables one of them
  logic op_grant;
  client_t op_winner;
  op_kind_t kind[Clients];
  logic [Clients-1:0] produce;
  logic [Clients-1:0] final_beat;
  logic [Clients-1:0] slot_done;
  op_kind_t win_kind;

  for (genvar client = 0; client < Clients; client++) begin : g_op
    always_comb begin
      if (want_err[client]) begin
        kind[client] = OP_ERR;
      end else if (want_flush[client]) begin
        kind[client] = OP_FLUSH;
      end else begin
        kind[client] = OP_READ;
      end
    end

    assign produce[client] = kind[client] != OP_READ || drain_entry[client].offset == '0
        || axi_done_q[client] != '0;
    assign final_beat[client] = kind[client] != OP_READ || (produce[client]
        && out_done_q[client] == drain_entry[client].out_beats - 1'b1);
    assign slot_done[client] = kind[client] == OP_READ
        && drain_beat_q[client] == slot_last_q[head_slot[client]];
  end

  slot_t win_head_slot;
  logic [BeatBits-1:0] win_drain_beat;
  logic win_produce;
  logic win_final;
  logic [OffsetBits:0] win_tail;
  logic [OffsetBits-1:0] win_offset;
  kl_job_t win_job;

  assign op_grant = |op_request;

  kl_dma_pick #(
      .Cfg    (Cfg),
      .Clients(Clients)
  ) u_op_pick (
      .request(op_request),
      .last   (drain_last_q),
      .winner (op_winner)
  );

  always_comb begin
    win_kind       = OP_READ;
    win_head_slot  = '0;
    win_drain_beat = '0;
    win_produce    = 1'b0;
    win_final      = 1'b0;
    win_tail       = '0;
    win_offset     = '0;
    win_job        = '0;
    for (int client = 0; client < Clients; client++) begin
      if (op_winner == client_t'(client)) begin
        win_kind       = kind[client];
        win_head_slot  = head_slot[client];
        win_drain_beat = drain_beat_q[client];
        win_produce    = produce[client];
        win_final      = final_beat[client];
        win_tail       = drain_entry[client].tail;
        win_offset     = drain_entry[client].offset;
        win_job        = drain_entry[client].job;
      end
    end
  end

  // slot RAM
  kl_ram_1r1w #(
      .Cfg  (Cfg),
      .Words(Slots * MaxBurst),
      .Width(DataBits)
  ) u_slots (
      .clk    (clk),
      .rd_en  (op_grant && win_kind == OP_READ),
      .rd_addr({win_head_slot, win_drain_beat}),
      .rd_data(ram_data),
      .wr_en  (r_known),
      .wr_addr({r_slot, r_beat}),
      .wr_data(r_data_q)
  );

  // R input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q  <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      rready_q  <= 1'b1;
      r_valid_q <= m_axi_rvalid && rready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid && rready_q) begin
      r_id_q <= m_axi_rid;
      r_data_q <= m_axi_rdata;
      r_error_q <= m_axi_rresp[1];
      r_last_q <= m_axi_rlast;
    end
  end

  // control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int client = 0; client < Clients; client++) begin
        entry_q[client][0] <= '0;
        entry_q[client][1] <= '0;
        issue_addr_q[client] <= '0;
        issue_mid_plus_q[client] <= '0;
        issue_top_plus_q[client] <= '0;
        issue_left_q[client] <= '0;
        order_write_q[client] <= '0;
        order_receive_q[client] <= '0;
        order_drain_q[client] <= '0;
        drain_beat_q[client] <= '0;
        axi_done_q[client] <= '0;
        out_done_q[client] <= '0;
        for (int slot = 0; slot < Slots; slot++) begin
          order_q[client][slot] <= '0;
        end
      end
      for (int slot = 0; slot < Slots; slot++) begin
        slot_last_q[slot] <= '0;
        slot_received_q[slot] <= '0;
      end
      issue_active_q <= '0;
      issue_fresh_q <= '0;
      issue_mid_ones_q <= '0;
      issue_seq_q <= '0;
      slot_used_q <= '0;
      slot_seq_q <= '0;
      drain_seq_q <= '0;
      err_sent_q <= '0;
      ar_valid_q <= 1'b0;
      ar_id_q <= '0;
      ar_addr_q <= '0;
      ar_len_q <= '0;
      ar_last_q <= '0;
      drain_last_q <= '0;
      op_valid_q <= 1'b0;
      op_client_q <= '0;
      op_kind_q <= OP_READ;
      op_produce_q <= 1'b0;
      op_final_q <= 1'b0;
      op_count_q <= '0;
      op_offset_q <= '0;
      op_job_q <= '0;
    end else begin
      // error responses and aborts mark the request
      if (r_known && r_error) begin
        entry_q[r_client][slot_seq_q[r_slot]].err <= 1'b1;
      end
      if (abort.valid) begin
        for (int client = 0; client < Clients; client++) begin
          for (int seq = 0; seq < 2; seq++) begin
            if (entry_q[client][seq].valid && entry_q[client][seq].job == abort.job) begin
              entry_q[client][seq].err <= 1'b1;
            end
          end
        end
      end

      // R beat written
      if (r_known) begin
        slot_received_q[r_slot] <= slot_received_q[r_slot] + 1'b1;
        if (r_last_q) begin
          order_receive_q[r_client] <= r_receive + 1'b1;
        end
      end

      // address channel
      if (m_axi_arready) begin
        ar_valid_q <= 1'b0;
      end
      for (int client = 0; client < Clients; client++) begin
        if (issue_active_q[client] && entry_q[client][issue_seq_q[client]].err) begin
          issue_active_q[client] <= 1'b0;
          issue_seq_q[client] <= !issue_seq_q[client];
        end
      end
      if (ar_grant) begin
        ar_valid_q <= 1'b1;
        ar_id_q <= ar_winner;
        ar_addr_q <= ar_issue_addr;
        ar_len_q <= BeatBits'(ar_beats - 1'b1);
        ar_last_q <= ar_winner;
        slot_used_q[free_slot] <= 1'b1;
        slot_seq_q[free_slot] <= ar_seq;
        slot_last_q[free_slot] <= BeatBits'(ar_beats - 1'b1);
        slot_received_q[free_slot] <= '0;
        order_q[ar_winner][ar_order_write[SlotBits-1:0]] <= free_slot;
        order_write_q[ar_winner] <= ar_order_write + 1'b1;
      end
      // A new request waits one cycle, in which its high block part plus one is formed.
      // The two halves are added and registered apart, because synthesis builds one
      // 48-bit increment as a ripple chain whatever its form in the source.
      for (int client = 0; client < Clients; client++) begin
        issue_fresh_q[client] <= 1'b0;
        issue_mid_plus_q[client] <= issue_addr_q[client][BeatBits+LowBlockBits+:MidBits] + 1'b1;
        issue_top_plus_q[client] <= issue_addr_q[client][BeatAddrBits-1-:TopBits] + 1'b1;
        issue_mid_ones_q[client] <= &issue_addr_q[client][BeatBits+LowBlockBits+:MidBits];
        if (ar_grant && ar_winner == client_t'(client)) begin
          issue_left_q[client] <= next_left[client];
          issue_addr_q[client] <= next_addr[client];
          if (burst_fits[client]) begin
            issue_active_q[client] <= 1'b0;
            issue_seq_q[client] <= !issue_seq_q[client];
          end
        end
      end

      // discards after an err beat
      for (int client = 0; client < Clients; client++) begin
        if (discard_pop[client]) begin
          slot_used_q[head_slot[client]] <= 1'b0;
          order_drain_q[client] <= order_drain_q[client] + 1'b1;
          drain_beat_q[client] <= '0;
        end
        if (discard_end[client]) begin
          entry_q[client][drain_seq_q[client]].valid <= 1'b0;
          drain_seq_q[client] <= !drain_seq_q[client];
          err_sent_q[client] <= 1'b0;
          axi_done_q[client] <= '0;
          out_done_q[client] <= '0;
        end
      end

      // drain operation
      op_valid_q <= op_grant;
      if (op_grant) begin
        drain_last_q <= op_winner;
        op_client_q <= op_winner;
        op_kind_q <= win_kind;
        op_produce_q <= win_produce;
        op_final_q <= win_final;
        op_count_q <= win_final ? win_tail : (OffsetBits + 1)'(Bytes);
        op_offset_q <= win_offset;
        op_job_q <= win_job;
      end
      for (int client = 0; client < Clients; client++) begin
        if (op_grant && op_winner == client_t'(client)) begin
          if (kind[client] == OP_READ) begin
            axi_done_q[client] <= axi_done_q[client] + 1'b1;
            if (produce[client]) begin
              out_done_q[client] <= out_done_q[client] + 1'b1;
            end
            if (slot_done[client]) begin
              slot_used_q[head_slot[client]] <= 1'b0;
              order_drain_q[client] <= order_drain_q[client] + 1'b1;
              drain_beat_q[client] <= '0;
            end else begin
              drain_beat_q[client] <= drain_beat_q[client] + 1'b1;
            end
          end
          if (kind[client] == OP_ERR) begin
            err_sent_q[client] <= 1'b1;
          end else if (final_beat[client]) begin
            entry_q[client][drain_seq_q[client]].valid <= 1'b0;
            drain_seq_q[client] <= !drain_seq_q[client];
            axi_done_q[client] <= '0;
            out_done_q[client] <= '0;
          end
        end
      end

      // new requests
      for (int client = 0; client < Clients; client++) begin
        if (req_fire[client]) begin
          entry_q[client][issue_seq_q[client]] <= new_entry[client];
          issue_active_q[client] <= 1'b1;
          issue_addr_q[client] <= rd_req[client].addr[AddrBits-1:OffsetBits];
          issue_fresh_q[client] <= 1'b1;
          issue_left_q[client] <= new_entry[client].axi_beats;
        end
      end
    end
  end

  // realignment and output FIFOs
  logic [2*DataBits-1:0] window;
  logic [DataBits-1:0] aligned;
  rdata_t out_beat;

  logic [DataBits-1:0] held;

  always_comb begin
    held = '0;
    for (int client = 0; client < Clients; client++) begin
      if (op_client_q == client_t'(client)) begin
        held = held_q[client];
      end
    end
  end

  assign window  = {ram_data, held};
  assign aligned = op_offset_q == '0 ? ram_data : DataBits'(window >> (8 * op_offset_q));

  always_ff @(posedge clk) begin
    if (op_valid_q && op_kind_q == OP_READ) begin
      held_q[op_client_q] <= ram_data;
    end
  end

  always_comb begin
    out_beat = '0;
    out_beat.data = op_kind_q == OP_ERR ? '0 : aligned;
    out_beat.count = op_count_q;
    out_beat.last = op_final_q;
    out_beat.err = op_kind_q == OP_ERR;
    out_beat.job = op_job_q;
  end

  for (genvar client = 0; client < Clients; client++) begin : g_out
    logic push;

    assign push = op_valid_q && op_produce_q && op_client_q == client_t'(client);

    kl_dma_fifo #(
        .Cfg   (Cfg),
        .Depth (OutDepth),
        .data_t(rdata_t)
    ) u_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (push),
        .push_data(out_beat),
        .pop      (rd_data_valid[client] && rd_data_ready[client]),
        .head     (rd_data[client]),
        .empty    (out_empty[client]),
        /* verilator lint_off PINCONNECTEMPTY */  // room is taken from the count
        .full     (),
        /* verilator lint_on PINCONNECTEMPTY */
        .count    (out_count[client])
    );

    assign rd_data_valid[client] = !out_empty[client];
  end

  // AXI outputs
  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_arid = IdBits'(ar_id_q);
  assign m_axi_araddr = {ar_addr_q, OffsetBits'(0)};
  assign m_axi_arlen = 8'(ar_len_q);
  assign m_axi_rready = rready_q;

  always_comb begin
    busy = |issue_active_q || |slot_used_q || ar_valid_q || r_valid_q || op_valid_q
        || !(&out_empty);
    for (int client = 0; client < Clients; client++) begin
      busy = busy || entry_q[client][0].valid || entry_q[client][1].valid;
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  logic [SlotBits+1:0] outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + (SlotBits + 2)'(m_axi_arvalid && m_axi_arready)
          - (SlotBits + 2)'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ) && $stable(
      m_axi_arid
  ))
  else $error("kl_dma_rd: AR changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> {1'b0, m_axi_araddr[11:0]} + (13'(m_axi_arlen) + 13'd1) * 13'(Bytes)
      <= 13'd4096)
  else $error("kl_dma_rd: read burst crosses 4 KB");

  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding_q <= (SlotBits + 2)'(Cfg.axi_max_reads))
  else $error("kl_dma_rd: %0d read bursts outstanding", outstanding_q);

  assert property (@(posedge clk) disable iff (!rst_n) r_valid_q |-> r_known)
  else $error("kl_dma_rd: R beat with unknown ID %0d", r_id_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      r_known |-> r_last_q == (r_beat == slot_last_q[r_slot]))
  else $error("kl_dma_rd: RLAST does not match the burst length");

  for (genvar client = 0; client < Clients; client++) begin : g_client_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_data_valid[client] && !rd_data_ready[client]
        |=> rd_data_valid[client] && $stable(
        rd_data[client]
    ))
    else $error("kl_dma_rd: client %0d read data changed before it was taken", client);

    assert property (@(posedge clk) disable iff (!rst_n)
        rd_req_valid[client] && rd_req_ready[client] |-> rd_req[client].len != '0)
    else $error("kl_dma_rd: client %0d requested 0 bytes", client);

    assert property (@(posedge clk) disable iff (!rst_n) burst_ready[client]
        |-> {issue_mid_ones_q[client] ? issue_top_plus_q[client]
        : issue_addr_q[client][BeatAddrBits-1-:TopBits], issue_mid_plus_q[client]}
        == issue_addr_q[client][BeatAddrBits-1:BeatBits+LowBlockBits] + 1'b1
        || !(&issue_addr_q[client][BeatBits+:LowBlockBits]))
    else $error("kl_dma_rd: client %0d high block part plus one is stale", client);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
