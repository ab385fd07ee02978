// Checks on the output writer, bound into every kl_unload
module kl_unload_props
  import kl_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input kl_unload_req_t unload_req,
    input logic           unload_req_valid,
    input logic           unload_req_ready,
    input logic           unload_data_last,
    input logic           unload_data_valid,
    input logic           unload_data_ready,
    input kl_dma_req_t    wr_req,
    input logic           wr_req_valid,
    input logic           wr_req_ready,
    input logic           wr_data_last,
    input logic           wr_data_valid,
    input logic           wr_data_ready,
    input kl_dma_wrsp_t   wr_rsp,
    input logic           wr_rsp_valid,
    input logic           wr_rsp_ready,
    input kl_dec_rsp_t    dec_rsp,
    input logic           dec_rsp_valid,
    input logic           dec_rsp_ready
);

  localparam int unsigned Entries = 4;
  localparam int unsigned EntryBits = 2;
  localparam int unsigned InBeatBits = SYM_IDX_BITS - $clog2(LANES) + 1;
  localparam int unsigned OutBeatBits = SYM_IDX_BITS + 3 - $clog2(DATA_BITS) + 1;

  typedef logic [EntryBits-1:0] entry_ptr_t;

  typedef struct packed {
    logic                   open;
    kl_unload_req_t         request;
    logic                   dma_asked;
    logic [InBeatBits-1:0]  in_left;
    logic [OutBeatBits-1:0] out_left;
    logic                   written;
    logic                   err;
  } entry_t;

  // events
  logic req_fire;
  logic in_fire;
  logic dma_req_fire;
  logic dma_data_fire;
  logic dma_rsp_fire;
  logic rsp_fire;

  assign req_fire = unload_req_valid && unload_req_ready;
  assign in_fire = unload_data_valid && unload_data_ready;
  assign dma_req_fire = wr_req_valid && wr_req_ready;
  assign dma_data_fire = wr_data_valid && wr_data_ready;
  assign dma_rsp_fire = wr_rsp_valid && wr_rsp_ready;
  assign rsp_fire = dec_rsp_valid && dec_rsp_ready;

  entry_t entry_q[Entries];
  entry_ptr_t accept_ptr_q;
  entry_ptr_t end_ptr_q;

  // oldest write job still waiting for its DMA request, its input beats, its output
  // beats and its write response
  function automatic logic [EntryBits:0] oldest(input entry_t entries[Entries], input entry_ptr_t start,
                                                input logic [1:0] kind);
    for (int step = 0; step < Entries; step++) begin
      entry_ptr_t index;
      logic wanted;
      index = start + EntryBits'(step);
      case (kind)
        2'd0: wanted = !entries[index].dma_asked;
        2'd1: wanted = entries[index].in_left != '0;
        2'd2: wanted = entries[index].out_left != '0;
        default: wanted = !entries[index].written;
      endcase
      if (entries[index].open && entries[index].request.write && wanted) begin
        return {1'b1, index};
      end
    end
    return '0;
  endfunction

  logic [EntryBits:0] ask_find;
  logic [EntryBits:0] in_find;
  logic [EntryBits:0] out_find;
  logic [EntryBits:0] write_find;
  entry_t ask_entry;
  entry_t in_entry;
  entry_t out_entry;
  entry_t head;

  assign ask_find = oldest(entry_q, accept_ptr_q, 2'd0);
  assign in_find = oldest(entry_q, accept_ptr_q, 2'd1);
  assign out_find = oldest(entry_q, accept_ptr_q, 2'd2);
  assign write_find = oldest(entry_q, accept_ptr_q, 2'd3);
  assign ask_entry = entry_q[ask_find[EntryBits-1:0]];
  assign in_entry = entry_q[in_find[EntryBits-1:0]];
  assign out_entry = entry_q[out_find[EntryBits-1:0]];
  assign head = entry_q[end_ptr_q];

  // expected DMA request, beats and response
  logic dma_req_ok;
  logic dma_data_ok;
  logic rsp_ok;
  logic entry_free;
  kl_status_t status_expected;

  assign dma_req_ok = ask_find[EntryBits] && wr_req.job == ask_entry.request.job
      && wr_req.addr == ask_entry.request.out_addr
      && wr_req.len == (16'(ask_entry.request.info_syms) * 16'(GF_BITS) + 16'd7) >> 3;
  assign dma_data_ok = out_find[EntryBits]
      && wr_data_last == (out_entry.out_left == OutBeatBits'(1));
  assign status_expected = head.request.write && head.err ? KL_ST_WRITE_ERR : head.request.status;
  assign rsp_ok = head.open && (!head.request.write || head.written)
      && dec_rsp.job == head.request.job && dec_rsp.status == status_expected
      && dec_rsp.iters == head.request.iters && dec_rsp.weight == head.request.weight;
  assign entry_free = !entry_q[accept_ptr_q].open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_ptr_q <= '0;
      end_ptr_q <= '0;
      for (int index = 0; index < Entries; index++) begin
        entry_q[index] <= '0;
      end
    end else begin
      if (dma_req_fire && ask_find[EntryBits]) begin
        entry_q[ask_find[EntryBits-1:0]].dma_asked <= 1'b1;
      end
      if (in_fire && in_find[EntryBits]) begin
        entry_q[in_find[EntryBits-1:0]].in_left <= in_entry.in_left - 1'b1;
      end
      if (dma_data_fire && out_find[EntryBits]) begin
        entry_q[out_find[EntryBits-1:0]].out_left <= out_entry.out_left - 1'b1;
      end
      if (dma_rsp_fire && write_find[EntryBits]) begin
        entry_q[write_find[EntryBits-1:0]].written <= 1'b1;
        entry_q[write_find[EntryBits-1:0]].err <= wr_rsp.err;
      end
      if (rsp_fire) begin
        entry_q[end_ptr_q].open <= 1'b0;
        end_ptr_q <= end_ptr_q + 1'b1;
      end
      if (req_fire) begin
        entry_q[accept_ptr_q] <= '{
            open: 1'b1,
            request: unload_req,
            dma_asked: 1'b0,
            in_left: InBeatBits'(((SYM_IDX_BITS + 1)'(unload_req.info_syms) + (SYM_IDX_BITS + 1)'(LANES - 1))
                >> $clog2(LANES)),
            out_left: OutBeatBits'(((SYM_IDX_BITS + 4)'(unload_req.info_syms) * (SYM_IDX_BITS + 4)'(GF_BITS)
                + (SYM_IDX_BITS + 4)'(DATA_BITS - 1)) >> $clog2(DATA_BITS)),
            written: 1'b0,
            err: 1'b0
        };
        accept_ptr_q <= accept_ptr_q + 1'b1;
      end
    end
  end

  // the DMA answers a request whose data has all gone, and the request and the last beat
  // may go in the same cycle as the answer
  logic answerable;
  entry_t write_entry;

  assign write_entry = entry_q[write_find[EntryBits-1:0]];
  assign answerable = write_find[EntryBits]
      && (write_entry.dma_asked || (dma_req_fire && ask_find == write_find))
      && (write_entry.out_left == '0
          || (write_entry.out_left == OutBeatBits'(1) && dma_data_fire && out_find == write_find));

`ifdef FORMAL
  // values one cycle back
  logic rsp_stall_q;
  kl_dma_wrsp_t wr_rsp_q;
  logic dec_stall_q;
  kl_dec_rsp_t dec_rsp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_stall_q <= 1'b0;
      dec_stall_q <= 1'b0;
    end else begin
      rsp_stall_q <= wr_rsp_valid && !wr_rsp_ready;
      dec_stall_q <= dec_rsp_valid && !dec_rsp_ready;
    end
  end

  always_ff @(posedge clk) begin
    wr_rsp_q <= wr_rsp;
    dec_rsp_q <= dec_rsp;
  end

  // kl_dma takes a client's data only after its request. Without this the writer can
  // finish a job whose DMA request still waits and overwrite that request.
  env_dma_order: assume property (@(posedge clk) disable iff (!rst_n)
      !dma_data_fire || !out_find[EntryBits] || out_entry.dma_asked || (dma_req_fire && ask_find == out_find));
  env_dma_rsp: assume property (@(posedge clk) disable iff (!rst_n)
      !wr_rsp_valid || (answerable && wr_rsp.job == write_entry.request.job));
  env_dma_rsp_hold: assume property (@(posedge clk) disable iff (!rst_n)
      !rsp_stall_q || (wr_rsp_valid && wr_rsp == wr_rsp_q));
  env_data: assume property (@(posedge clk) disable iff (!rst_n)
      !unload_data_valid || (in_find[EntryBits] && unload_data_last == (in_entry.in_left == InBeatBits'(1))));
  env_request: assume property (@(posedge clk) disable iff (!rst_n)
      !unload_req_valid || !unload_req.write || unload_req.info_syms != '0);

  ul_capacity: assert property (@(posedge clk) disable iff (!rst_n) !req_fire || entry_free);
  ul_dma_request: assert property (@(posedge clk) disable iff (!rst_n) !dma_req_fire || dma_req_ok);
  ul_dma_data: assert property (@(posedge clk) disable iff (!rst_n) !dma_data_fire || dma_data_ok);
  ul_response: assert property (@(posedge clk) disable iff (!rst_n) !rsp_fire || rsp_ok);
  ul_rsp_stable: assert property (@(posedge clk) disable iff (!rst_n)
      !dec_stall_q || (dec_rsp_valid && dec_rsp == dec_rsp_q));
`else
  /* verilator lint_off SYNCASYNCNET */
  env_dma_rsp: assume property (@(posedge clk) disable iff (!rst_n)
      wr_rsp_valid |-> answerable && wr_rsp.job == write_entry.request.job)
  else $error("kl_unload_props: write response without a finished write");

  env_data: assume property (@(posedge clk) disable iff (!rst_n)
      unload_data_valid |-> in_find[EntryBits] && unload_data_last == (in_entry.in_left == InBeatBits'(1)))
  else $error("kl_unload_props: symbol beat out of place");

  ul_capacity: assert property (@(posedge clk) disable iff (!rst_n) req_fire |-> entry_free)
  else $error("kl_unload_props: more requests open than the checks can follow");

  ul_dma_request: assert property (@(posedge clk) disable iff (!rst_n) dma_req_fire |-> dma_req_ok)
  else $error("kl_unload_props: DMA request for job %0d out of place", wr_req.job);

  ul_dma_data: assert property (@(posedge clk) disable iff (!rst_n) dma_data_fire |-> dma_data_ok)
  else $error("kl_unload_props: DMA beat out of place");

  ul_response: assert property (@(posedge clk) disable iff (!rst_n) rsp_fire |-> rsp_ok)
  else $error("kl_unload_props: response for job %0d out of place", dec_rsp.job);

  ul_rsp_stable: assert property (@(posedge clk) disable iff (!rst_n)
      dec_rsp_valid && !dec_rsp_ready |=> dec_rsp_valid && $stable(dec_rsp))
  else $error("kl_unload_props: response changed while it waited");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

bind kl_unload kl_unload_props u_props (
    .unload_data_last(unload_data.last),
    .wr_data_last    (wr_data.last),
    .*
);
