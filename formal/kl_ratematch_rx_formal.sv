// Proof harness of the LLR fetch
module kl_ratematch_rx_formal
  import kl_pkg::*;
(
    input logic                   clk,
    input kl_code_table_t         codes,
    input kl_load_req_t           load_req,
    input logic                   load_req_valid,
    input kl_abort_t              abort,
    input logic                   llr_rd_req_ready,
    input kl_dma_rdata_t          llr_rd_data,
    input logic                   llr_rd_data_valid,
    input logic                   stage_idle,
    input logic                   stage_busy,
    input logic                   fetched_ready
);

  localparam int unsigned StageWordBits = $clog2(MAX_BUF_LEN / LANES);

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  logic load_req_ready;
  kl_dma_req_t llr_rd_req;
  logic llr_rd_req_valid;
  logic llr_rd_data_ready;
  logic add_valid;
  logic [StageWordBits-1:0] add_word;
  logic [LANES-1:0] add_mask;
  kl_llr_in_t [LANES-1:0] add_llr;
  logic stage_clear;
  kl_load_req_t fetched;
  kl_status_t fetched_status;
  logic fetched_valid;
  logic busy;

  kl_ratematch_rx u_dut (.*);

endmodule
