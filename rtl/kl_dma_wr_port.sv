// One write client of the AXI4 manager. The client's beats are shifted to the
// byte offset of the address and written with their strobes into a buffer of
// two bursts, and the planner offers the next burst once all of its beats are
// in the buffer. The W streamer reads the buffer back in the same order.
module kl_dma_wr_port
  import kl_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter type req_t = kl_dma_req_t,
    parameter type wdata_t = kl_dma_wdata_t,
    localparam int unsigned AddrBits = Cfg.axi_addr_bits,
    localparam int unsigned DataBits = Cfg.axi_data_bits,
    localparam int unsigned Bytes = DataBits / 8,
    localparam int unsigned OffsetBits = $clog2(Bytes),
    localparam int unsigned BeatAddrBits = AddrBits - OffsetBits,
    localparam int unsigned BeatBits = $clog2(Cfg.axi_max_burst)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  req_t                       req,
    input  logic                       req_valid,
    output logic                       req_ready,
    input  wdata_t                     data,
    input  logic                       data_valid,
    output logic                       data_ready,
    output logic    [BeatAddrBits-1:0] burst_addr,
    output logic    [      BeatBits:0] burst_beats,
    output logic                       burst_last,
    output kl_job_t                    burst_job,
    output logic                       burst_valid,
    input  logic                       burst_take,
    input  logic                       buf_rd_en,
    output logic    [    DataBits-1:0] buf_rd_data,
    output logic    [       Bytes-1:0] buf_rd_strb,
    output logic                       busy
);

  localparam int unsigned MaxBurst = Cfg.axi_max_burst;
  // Writes are records and output buffers of a few KB at most, so the port keeps 16-bit
  // lengths. Only cost fetches on the read side need the request's 17th bit.
  localparam int unsigned LenBits = 16;
  localparam int unsigned CountBits = LenBits - OffsetBits + 1;
  localparam int unsigned BufDepth = 2 * MaxBurst;
  localparam int unsigned BufBits = $clog2(BufDepth);
  localparam int unsigned BlockBits = BeatAddrBits - BeatBits;
  localparam int unsigned LowBlockBits = 8;
  localparam int unsigned MidBits = (BlockBits - LowBlockBits) / 2;
  localparam int unsigned TopBits = BlockBits - LowBlockBits - MidBits;

  typedef logic [CountBits-1:0] count_t;
  typedef logic [BeatBits:0] burst_t;

  typedef struct packed {
    logic [BeatAddrBits-1:0] addr;
    count_t                  beats;
    kl_job_t                 job;
  } plan_t;

  // a plan's next burst, the state after it and its block number plus one
  typedef struct packed {
    burst_t                  beats;
    logic                    fits;
    logic [BeatBits-1:0]     next_low;
    logic                    next_block;
    count_t                  next_left;
    logic [LowBlockBits-1:0] low_plus;
    logic [MidBits-1:0]      mid_plus;
    logic [TopBits-1:0]      top_plus;
    logic                    low_ones;
    logic                    mid_ones;
  } offer_t;

  // Bursts end on MaxBurst boundaries, so none crosses 4 KB. The block number plus one is
  // kept in three parts, because synthesis builds a 56-bit increment as a ripple chain
  // whatever its form in the source.
  function automatic offer_t plan_offer(logic [BeatAddrBits-1:0] addr, count_t left);
    offer_t offer;
    burst_t to_boundary;
    logic [MidBits-1:0] mid;
    logic [TopBits-1:0] top;
    to_boundary = burst_t'(MaxBurst) - burst_t'(addr[BeatBits-1:0]);
    {top, mid} = addr[BeatAddrBits-1:BeatBits+LowBlockBits];
    offer.fits = left <= count_t'(to_boundary);
    offer.beats = offer.fits ? burst_t'(left) : to_boundary;
    offer.next_low = addr[BeatBits-1:0] + BeatBits'(offer.beats);
    offer.next_block = offer.beats == to_boundary;
    offer.next_left = left - count_t'(offer.beats);
    offer.low_plus = addr[BeatBits+:LowBlockBits] + 1'b1;
    offer.mid_plus = mid + 1'b1;
    offer.top_plus = top + 1'b1;
    offer.low_ones = &addr[BeatBits+:LowBlockBits];
    offer.mid_ones = &mid;
    return offer;
  endfunction

  // fill state
  logic fill_active_q;
  logic [OffsetBits-1:0] fill_offset_q;
  logic [OffsetBits-1:0] fill_end_q;
  count_t fill_out_beats_q;
  count_t fill_axi_beats_q;
  count_t fill_count_q;
  logic [DataBits-1:0] held_q;

  // buffer
  logic [BufBits-1:0] write_ptr_q;
  logic [BufBits-1:0] read_ptr_q;
  logic [BufBits:0] level_q;
  logic stage_valid_q;
  logic [BufBits-1:0] stage_addr_q;
  logic [DataBits-1:0] stage_data_q;
  logic [Bytes-1:0] stage_strb_q;

  // planner
  logic plan_active_q;
  logic [BeatAddrBits-1:0] plan_addr_q;
  kl_job_t plan_job_q;
  offer_t offer_q;
  logic [BufBits:0] avail_q;
  plan_t plan_head;
  plan_t plan_new;
  logic plan_empty;
  logic plan_full;
  logic plan_load;

  // request intake
  logic req_fire;
  logic [OffsetBits-1:0] req_offset;
  logic [LenBits-1:0] req_len;
  logic [LenBits:0] req_span;
  logic [LenBits:0] req_padded;

  assign req_ready = !fill_active_q && !plan_full;
  assign req_fire = req_valid && req_ready;
  assign req_offset = req.addr[OffsetBits-1:0];
  assign req_len = LenBits'(req.len);
  assign req_span = (LenBits + 1)'(req_offset) + (LenBits + 1)'(req_len) + (LenBits + 1)'(Bytes - 1);
  assign req_padded = (LenBits + 1)'(req_len) + (LenBits + 1)'(Bytes - 1);

  always_comb begin
    plan_new.addr  = req.addr[AddrBits-1:OffsetBits];
    plan_new.beats = count_t'(req_span >> OffsetBits);
    plan_new.job   = req.job;
  end

  // shift to the address offset, with a flush beat when the tail spills into one more beat
  logic room;
  logic take;
  logic flush;
  logic produce;
  logic first_beat;
  logic final_beat;
  logic [2*DataBits-1:0] window;
  logic [DataBits-1:0] aligned;
  logic [Bytes-1:0] first_mask;
  logic [Bytes-1:0] final_mask;
  logic [Bytes-1:0] strb;

  assign room = level_q < (BufBits + 1)'(BufDepth);
  assign data_ready = fill_active_q && fill_count_q < fill_out_beats_q && room;
  assign take = data_valid && data_ready;
  assign flush = fill_active_q && fill_count_q == fill_out_beats_q
      && fill_count_q < fill_axi_beats_q && room;
  assign produce = take || flush;
  assign first_beat = fill_count_q == '0;
  assign final_beat = fill_count_q == fill_axi_beats_q - 1'b1;

  assign window = {flush ? DataBits'(0) : data.data, held_q};
  assign aligned = DataBits'(window >> (8 * (Bytes - int'(fill_offset_q))));
  assign first_mask = '1 << fill_offset_q;
  assign final_mask = '1 >> (Bytes - 1 - int'(fill_end_q));
  assign strb = (first_beat ? first_mask : '1) & (final_beat ? final_mask : '1);

  always_ff @(posedge clk) begin
    if (take) begin
      held_q <= data.data;
    end
    if (produce) begin
      stage_addr_q <= write_ptr_q;
      stage_data_q <= aligned;
      stage_strb_q <= strb;
    end
  end

  // The offer that follows a take or a load is formed from registers every cycle, so a take
  // only enables the offer registers and the next burst is on offer in the following cycle.
  // One plan_offer serves both cases, selected by plan_active_q, because synthesis merges two
  // copies with the take as their select and puts the whole offer behind the arbiter.
  logic [BlockBits-1:0] block;
  logic [MidBits-1:0] mid;
  logic [TopBits-1:0] top;
  logic [BlockBits-1:0] block_plus;
  logic [BeatAddrBits-1:0] taken_addr;
  logic [BeatAddrBits-1:0] next_addr;
  count_t next_left;
  offer_t next_offer;

  assign block = plan_addr_q[BeatAddrBits-1:BeatBits];
  assign {top, mid} = block[BlockBits-1:LowBlockBits];
  assign block_plus = {
    offer_q.low_ones && offer_q.mid_ones ? offer_q.top_plus : top,
    offer_q.low_ones ? offer_q.mid_plus : mid,
    offer_q.low_plus
  };
  assign taken_addr = {offer_q.next_block ? block_plus : block, offer_q.next_low};
  assign next_addr = plan_active_q ? taken_addr : plan_head.addr;
  assign next_left = plan_active_q ? offer_q.next_left : plan_head.beats;
  assign next_offer = plan_offer(next_addr, next_left);

  assign burst_beats = offer_q.beats;
  assign burst_last = offer_q.fits;
  assign burst_addr = plan_addr_q;
  assign burst_job = plan_job_q;
  assign burst_valid = plan_active_q && avail_q >= (BufBits + 1)'(offer_q.beats);
  assign plan_load = !plan_active_q && !plan_empty;

  logic [BufBits:0] avail_fill;
  logic [BufBits:0] avail_after_take;

  assign avail_fill = avail_q + (BufBits + 1)'(stage_valid_q);
  assign avail_after_take = avail_fill - (BufBits + 1)'(offer_q.beats);

  kl_dma_fifo #(
      .Cfg   (Cfg),
      .Depth (2),
      .data_t(plan_t)
  ) u_plan (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (req_fire),
      .push_data(plan_new),
      .pop      (plan_load),
      .head     (plan_head),
      .empty    (plan_empty),
      .full     (plan_full),
      /* verilator lint_off PINCONNECTEMPTY */  // empty and full are enough here
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_active_q <= 1'b0;
      fill_offset_q <= '0;
      fill_end_q <= '0;
      fill_out_beats_q <= '0;
      fill_axi_beats_q <= '0;
      fill_count_q <= '0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      level_q <= '0;
      stage_valid_q <= 1'b0;
      plan_active_q <= 1'b0;
      plan_addr_q <= '0;
      plan_job_q <= '0;
      offer_q <= '0;
      avail_q <= '0;
    end else begin
      // fill
      if (req_fire) begin
        fill_active_q <= 1'b1;
        fill_offset_q <= req_offset;
        fill_end_q <= req_offset + req.len[OffsetBits-1:0] - 1'b1;
        fill_out_beats_q <= count_t'(req_padded >> OffsetBits);
        fill_axi_beats_q <= plan_new.beats;
        fill_count_q <= '0;
      end
      if (produce) begin
        fill_count_q <= fill_count_q + 1'b1;
        write_ptr_q  <= write_ptr_q + 1'b1;
        if (final_beat) begin
          fill_active_q <= 1'b0;
        end
      end
      stage_valid_q <= produce;
      level_q <= level_q + (BufBits + 1)'(produce) - (BufBits + 1)'(buf_rd_en);
      if (buf_rd_en) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end

      // planner
      avail_q <= burst_take ? avail_after_take : avail_fill;
      if (plan_load || burst_take) begin
        plan_addr_q <= next_addr;
        offer_q <= next_offer;
      end
      if (plan_load) begin
        plan_active_q <= 1'b1;
        plan_job_q <= plan_head.job;
      end
      if (burst_take && offer_q.fits) begin
        plan_active_q <= 1'b0;
      end
    end
  end

  // buffer RAM, strobes beside the data
  logic [DataBits+Bytes-1:0] buf_word;

  kl_ram_1r1w #(
      .Cfg  (Cfg),
      .Words(BufDepth),
      .Width(DataBits + Bytes)
  ) u_buffer (
      .clk    (clk),
      .rd_en  (buf_rd_en),
      .rd_addr(read_ptr_q),
      .rd_data(buf_word),
      .wr_en  (stage_valid_q),
      .wr_addr(stage_addr_q),
      .wr_data({stage_strb_q, stage_data_q})
  );

  assign buf_rd_data = buf_word[DataBits-1:0];
  assign buf_rd_strb = buf_word[DataBits+:Bytes];

  assign busy = fill_active_q || !plan_empty || plan_active_q || level_q != '0 || stage_valid_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n) take |-> data.last == (fill_count_q
      == fill_out_beats_q - 1'b1))
  else $error("kl_dma_wr_port: last flag on beat %0d of %0d", fill_count_q, fill_out_beats_q);

  assert property (@(posedge clk) disable iff (!rst_n) req_fire |-> req.len != '0 &&
      req.len >> LenBits == '0)
  else $error("kl_dma_wr_port: request for 0 bytes or past the port's length");

  assert property (@(posedge clk) disable iff (!rst_n) buf_rd_en |-> level_q != '0)
  else $error("kl_dma_wr_port: buffer read while empty");

  assert property (@(posedge clk) disable iff (!rst_n) burst_take |-> burst_valid)
  else $error("kl_dma_wr_port: burst taken before it was ready");

  assert property (@(posedge clk) disable iff (!rst_n) burst_valid |-> offer_q.beats != '0
      && offer_q.beats <= burst_t'(MaxBurst))
  else $error("kl_dma_wr_port: burst of %0d beats on offer", offer_q.beats);

  assert property (@(posedge clk) disable iff (!rst_n) plan_active_q |-> offer_q == plan_offer(
      plan_addr_q, count_t'(offer_q.beats) + offer_q.next_left
  ))
  else $error("kl_dma_wr_port: burst on offer does not match the plan address");

  assert property (@(posedge clk) disable iff (!rst_n) burst_valid && offer_q.next_block
      |-> block_plus == block + 1'b1)
  else $error("kl_dma_wr_port: next block number is stale");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
