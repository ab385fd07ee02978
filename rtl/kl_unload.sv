// Output writer of the decoder. Each beat of 16 information symbols is 96
// packed bits, so we collect them in 32-bit units and send 128-bit beats to the
// DMA, the symbols past info_syms set to 0. The response waits for the write's
// response, and a job without output answers at once, always in request order.
module kl_unload
  import kl_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter type req_t = kl_unload_req_t,
    parameter type rsp_t = kl_dec_rsp_t
) (
    input  logic          clk,
    input  logic          rst_n,
    input  req_t          unload_req,
    input  logic          unload_req_valid,
    output logic          unload_req_ready,
    input  kl_sym_beat_t  unload_data,
    input  logic          unload_data_valid,
    output logic          unload_data_ready,
    output kl_dma_req_t   wr_req,
    output logic          wr_req_valid,
    input  logic          wr_req_ready,
    output kl_dma_wdata_t wr_data,
    output logic          wr_data_valid,
    input  logic          wr_data_ready,
    input  kl_dma_wrsp_t  wr_rsp,
    input  logic          wr_rsp_valid,
    output logic          wr_rsp_ready,
    output rsp_t          dec_rsp,
    output logic          dec_rsp_valid,
    input  logic          dec_rsp_ready
);

  localparam int unsigned PieceBits = LANES * GF_BITS;
  localparam int unsigned LaneBits = $clog2(LANES);
  localparam int unsigned BitCount = SYM_IDX_BITS + 3;
  localparam int unsigned BeatCountBits = BitCount - $clog2(DATA_BITS) + 1;
  localparam int unsigned InBeatBits = SYM_IDX_BITS - LaneBits + 1;
  localparam int unsigned PendingDepth = 2;

  typedef struct packed {
    req_t request;
    logic wait_write;
  } pending_t;

  // request intake
  logic active_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the status fields travel in the pending queue
  req_t req_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic req_valid_q;
  logic [InBeatBits-1:0] in_left_q;
  logic [InBeatBits-1:0] in_beat_q;
  logic [BeatCountBits-1:0] out_left_q;
  pending_t pending_new;
  pending_t pending_head;
  logic pending_empty;
  logic pending_full;
  logic pending_pop;
  logic req_fire;
  logic [BitCount-1:0] bit_count;

  assign unload_req_ready = !active_q && !pending_full;
  assign req_fire = unload_req_valid && unload_req_ready;
  assign bit_count = BitCount'(unload_req.info_syms) * BitCount'(GF_BITS);
  assign pending_new.request = unload_req;
  assign pending_new.wait_write = unload_req.write;

  kl_dma_fifo #(
      .Cfg   (Cfg),
      .Depth (PendingDepth),
      .data_t(pending_t)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (req_fire),
      .push_data(pending_new),
      .pop      (pending_pop),
      .head     (pending_head),
      .empty    (pending_empty),
      .full     (pending_full),
      /* verilator lint_off PINCONNECTEMPTY */  // empty and full are enough here
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // symbols to packed bits, those past info_syms cleared
  logic out_valid_q;
  kl_dma_wdata_t out_q;
  logic take;
  logic pop;
  logic final_beat;
  logic in_open;
  logic piece_ready;
  logic out_open;
  logic packed_valid;
  logic [DATA_BITS-1:0] packed_beat;
  logic [PieceBits-1:0] piece;

  assign in_open = active_q && in_left_q != '0;
  assign out_open = (!out_valid_q || wr_data_ready) && out_left_q != '0;
  assign unload_data_ready = in_open && piece_ready;
  assign take = unload_data_valid && unload_data_ready;
  assign final_beat = out_left_q == BeatCountBits'(1);
  assign pop = packed_valid && out_open;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [SYM_IDX_BITS:0] symbol;

    assign symbol = (SYM_IDX_BITS + 1)'({in_beat_q, LaneBits'(lane)});
    assign piece[lane*GF_BITS+:GF_BITS] = symbol < (SYM_IDX_BITS + 1)'(req_q.info_syms)
        ? unload_data.sym[lane] : '0;
  end

  kl_pack_bytes #(
      .Cfg      (Cfg),
      .PieceBits(PieceBits),
      .BeatBits (DATA_BITS)
  ) u_pack (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (req_fire),
      .piece_valid(unload_data_valid && in_open),
      .piece_ready(piece_ready),
      .piece      (piece),
      .flush      (in_left_q == '0),
      .beat_valid (packed_valid),
      .beat_ready (out_open),
      .beat       (packed_beat)
  );

  always_ff @(posedge clk) begin
    if (req_fire) begin
      req_q <= unload_req;
    end
    if (pop) begin
      out_q.data <= packed_beat;
      out_q.last <= final_beat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      req_valid_q <= 1'b0;
      in_left_q <= '0;
      in_beat_q <= '0;
      out_left_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (wr_req_ready) begin
        req_valid_q <= 1'b0;
      end
      if (wr_data_ready) begin
        out_valid_q <= 1'b0;
      end
      if (pop) begin
        out_valid_q <= 1'b1;
        out_left_q  <= out_left_q - 1'b1;
      end
      if (take) begin
        in_left_q <= in_left_q - 1'b1;
        in_beat_q <= in_beat_q + 1'b1;
      end
      // a job stays active until its DMA request is taken, because the DMA may take data first
      if (active_q && !req_valid_q && in_left_q == '0 && out_left_q == '0 && !out_valid_q) begin
        active_q <= 1'b0;
      end
      if (req_fire && unload_req.write) begin
        active_q <= 1'b1;
        req_valid_q <= 1'b1;
        in_left_q <= InBeatBits'(((SYM_IDX_BITS + 1)'(unload_req.info_syms) + (SYM_IDX_BITS + 1)'(LANES - 1))
            >> LaneBits);
        in_beat_q <= '0;
        out_left_q <= BeatCountBits'((bit_count + BitCount'(DATA_BITS - 1)) >> $clog2(DATA_BITS));
      end
    end
  end

  always_comb begin
    wr_req = '0;
    wr_req.addr = req_q.out_addr;
    wr_req.len = (DMA_LEN_BITS'(req_q.info_syms) * DMA_LEN_BITS'(GF_BITS) + DMA_LEN_BITS'(7)) >> 3;
    wr_req.job = req_q.job;
  end

  assign wr_req_valid  = req_valid_q;
  assign wr_data       = out_q;
  assign wr_data_valid = out_valid_q;

  // responses in request order; ready comes from registers only
  logic rsp_valid_q;
  rsp_t rsp_q;
  logic rsp_load;

  assign wr_rsp_ready = !pending_empty && pending_head.wait_write && !rsp_valid_q;
  assign rsp_load = !pending_empty && !rsp_valid_q && (!pending_head.wait_write || wr_rsp_valid);
  assign pending_pop = rsp_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      if (dec_rsp_ready) begin
        rsp_valid_q <= 1'b0;
      end
      if (rsp_load) begin
        rsp_valid_q <= 1'b1;
        rsp_q.job <= pending_head.request.job;
        rsp_q.status <= pending_head.wait_write && wr_rsp.err ? KL_ST_WRITE_ERR
            : pending_head.request.status;
        rsp_q.iters <= pending_head.request.iters;
        rsp_q.weight <= pending_head.request.weight;
      end
    end
  end

  assign dec_rsp = rsp_q;
  assign dec_rsp_valid = rsp_valid_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(
      wr_req
  ))
  else $error("kl_unload: DMA request changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      wr_data_valid && !wr_data_ready |=> wr_data_valid && $stable(
      wr_data
  ))
  else $error("kl_unload: DMA data changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      dec_rsp_valid && !dec_rsp_ready |=> dec_rsp_valid && $stable(
      dec_rsp
  ))
  else $error("kl_unload: response changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> unload_data.last == (in_left_q == InBeatBits'(1)))
  else $error("kl_unload: last flag with %0d beats to go", in_left_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      wr_rsp_valid && wr_rsp_ready |-> wr_rsp.job == pending_head.request.job)
  else
    $error(
        "kl_unload: write response for job %0d, expected %0d", wr_rsp.job, pending_head.request.job
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      req_fire && unload_req.write |-> unload_req.info_syms != '0)
  else $error("kl_unload: write of no symbols");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
