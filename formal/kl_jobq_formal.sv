// Proof harness of the job table with the descriptor fetch cut off
module kl_jobq_formal
  import kl_pkg::*;
#(
    parameter int unsigned Jobs = 4,
    parameter int unsigned Slots = 2,
    parameter int unsigned Rings = 2,
    localparam int unsigned IndexBits = 15
) (
    input logic                                    clk,
    input kl_addr_t      [RINGS-1:0]               ring_base,
    input logic          [RINGS-1:0][3:0]          ring_size,
    input logic          [RINGS-1:0][IndexBits-1:0] ring_head,
    input logic          [RINGS-1:0]               ring_enable,
    input logic          [RINGS-1:0]               ring_reset,
    input kl_addr_t                                cpl_base,
    input logic          [3:0]                     cpl_size,
    input logic          [IndexBits-1:0]           cpl_tail,
    input logic                                    cpl_enable,
    input logic                                    cpl_reset,
    input logic          [ITER_BITS-1:0]           def_iter,
    input kl_cost_t                                cnp_offset,
    input logic          [CODES-1:0]               code_valid,
    input kl_code_table_t                          codes,
    input logic                                    abort_valid,
    input logic          [TAG_BITS-1:0]            abort_tag,
    input logic                                    flush_valid,
    input logic          [RINGS-1:0]               flush_mask,
    input logic                                    slot_inv_valid,
    input logic          [SLOT_BITS-1:0]           slot_inv_slot,
    input logic                                    desc_rd_req_ready,
    input kl_dma_rdata_t                           desc_rd_data,
    input logic                                    desc_rd_data_valid,
    input logic                                    cpl_wr_req_ready,
    input logic                                    cpl_wr_data_ready,
    input kl_dma_wrsp_t                            cpl_wr_rsp,
    input logic                                    cpl_wr_rsp_valid,
    input logic                                    dma_busy,
    input logic                                    load_req_ready,
    input kl_load_rsp_t                            load_rsp,
    input logic                                    load_rsp_valid,
    input logic                                    dec_req_ready,
    input kl_ctx_free_t                            ctx_free,
    input kl_dec_rsp_t                             dec_rsp,
    input logic                                    dec_rsp_valid,
    input logic                                    enc_req_ready,
    input kl_enc_rsp_t                             enc_rsp,
    input logic                                    enc_rsp_valid,
    input logic                                    hist_event_ready
);

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  logic [RINGS-1:0][IndexBits-1:0] ring_tail;
  logic [RINGS-1:0] ring_disable;
  logic [IndexBits-1:0] cpl_head;
  logic [CODES-1:0] code_in_use;
  logic cpl_written;
  logic cpl_write_err;
  logic desc_err;
  logic idle;
  kl_dma_req_t desc_rd_req;
  logic desc_rd_req_valid;
  logic desc_rd_data_ready;
  kl_dma_req_t cpl_wr_req;
  logic cpl_wr_req_valid;
  kl_dma_wdata_t cpl_wr_data;
  logic cpl_wr_data_valid;
  logic cpl_wr_rsp_ready;
  kl_load_req_t load_req;
  logic load_req_valid;
  logic load_rsp_ready;
  kl_slot_inv_t slot_inv;
  kl_abort_t load_abort;
  kl_dec_req_t dec_req;
  logic dec_req_valid;
  kl_abort_t dec_abort;
  logic dec_rsp_ready;
  kl_enc_req_t enc_req;
  logic enc_req_valid;
  logic enc_rsp_ready;
  kl_hist_event_t hist_event;
  logic hist_event_valid;

  // The fetch hands out only the first Jobs jobs, and descriptors name the first Slots
  // slots and come from the first Rings rings.
  env_jobs: assume property (@(posedge clk) !u_dut.alloc_valid || u_dut.alloc_job < JOB_BITS'(Jobs));
  env_slots: assume property (@(posedge clk) u_dut.arrive_desc.slot < SLOT_BITS'(Slots));
  env_rings: assume property (@(posedge clk) u_dut.alloc_ring < RING_BITS'(Rings));

  kl_jobq u_dut (.*);

endmodule
