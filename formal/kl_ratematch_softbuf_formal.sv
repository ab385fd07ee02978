// Proof harness of the HARQ commit stage
module kl_ratematch_softbuf_formal
  import kl_pkg::*;
(
    input logic                              clk,
    input kl_code_table_t                    codes,
    input kl_load_req_t                      job,
    input kl_status_t                        job_status,
    input logic                              job_valid,
    input kl_abort_t                         abort,
    input kl_slot_inv_t                      slot_inv,
    input kl_llr_t         [LANES-1:0]       stage_rd_llr,
    input logic                              load_rsp_ready
);

  localparam int unsigned StageWordBits = $clog2(MAX_BUF_LEN / LANES);

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  logic job_ready;
  logic [HARQ_SLOTS-1:0] slot_valid;
  logic stage_busy;
  logic stage_rd_en;
  logic [StageWordBits-1:0] stage_rd_word;
  kl_ctx_start_t ctx_start;
  kl_ctx_wr_t ctx_wr;
  logic ctx_wr_valid;
  kl_load_rsp_t load_rsp;
  logic load_rsp_valid;
  logic busy;

  kl_ratematch_softbuf u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .codes         (codes),
      .job           (job),
      .job_status    (job_status),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .abort         (abort),
      .slot_inv      (slot_inv),
      .slot_valid    (slot_valid),
      .stage_busy    (stage_busy),
      .stage_rd_en   (stage_rd_en),
      .stage_rd_word (stage_rd_word),
      .stage_rd_llr  (stage_rd_llr),
      .ctx_start     (ctx_start),
      .ctx_wr        (ctx_wr),
      .ctx_wr_valid  (ctx_wr_valid),
      .load_rsp      (load_rsp),
      .load_rsp_valid(load_rsp_valid),
      .load_rsp_ready(load_rsp_ready),
      .busy          (busy)
  );

endmodule
