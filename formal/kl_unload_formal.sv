// Proof harness of the output writer with short jobs
module kl_unload_formal
  import kl_pkg::*;
#(
    parameter int unsigned MaxSyms = 48
) (
    input logic           clk,
    input kl_unload_req_t unload_req,
    input logic           unload_req_valid,
    input kl_sym_beat_t   unload_data,
    input logic           unload_data_valid,
    input logic           wr_req_ready,
    input logic           wr_data_ready,
    input kl_dma_wrsp_t   wr_rsp,
    input logic           wr_rsp_valid,
    input logic           dec_rsp_ready
);

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  logic unload_req_ready;
  logic unload_data_ready;
  kl_dma_req_t wr_req;
  logic wr_req_valid;
  kl_dma_wdata_t wr_data;
  logic wr_data_valid;
  logic wr_rsp_ready;
  kl_dec_rsp_t dec_rsp;
  logic dec_rsp_valid;

  env_short: assume property (@(posedge clk) unload_req.info_syms <= SYM_IDX_BITS'(MaxSyms));

  kl_unload u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .unload_req       (unload_req),
      .unload_req_valid (unload_req_valid),
      .unload_req_ready (unload_req_ready),
      .unload_data      (unload_data),
      .unload_data_valid(unload_data_valid),
      .unload_data_ready(unload_data_ready),
      .wr_req           (wr_req),
      .wr_req_valid     (wr_req_valid),
      .wr_req_ready     (wr_req_ready),
      .wr_data          (wr_data),
      .wr_data_valid    (wr_data_valid),
      .wr_data_ready    (wr_data_ready),
      .wr_rsp           (wr_rsp),
      .wr_rsp_valid     (wr_rsp_valid),
      .wr_rsp_ready     (wr_rsp_ready),
      .dec_rsp          (dec_rsp),
      .dec_rsp_valid    (dec_rsp_valid),
      .dec_rsp_ready    (dec_rsp_ready)
  );

endmodule
