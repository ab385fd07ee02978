// Rate matching and HARQ. The receive path fetches a job's LLRs into the
// staging buffer, copies or adds them into the job's HARQ slot and writes the
// slot to the decoder's LLR context, while the next job's fetch goes on. A
// symbol-cost job has a fetch of its own that writes the context directly, and
// the two fetches take turns on the DMA read client. The transmit path is
// independent and turns a codeword into E packed bits.
module kl_ratematch
  import kl_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter type load_req_t = kl_load_req_t,
    parameter type load_rsp_t = kl_load_rsp_t,
    parameter type hdr_t = kl_cw_hdr_t,
    parameter type enc_rsp_t = kl_enc_rsp_t
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  kl_code_table_t                  codes,
    input  load_req_t                       load_req,
    input  logic                            load_req_valid,
    output logic                            load_req_ready,
    output load_rsp_t                       load_rsp,
    output logic                            load_rsp_valid,
    input  logic                            load_rsp_ready,
    input  kl_slot_inv_t                    slot_inv,
    /* verilator lint_off SYMRSVDWORD */  // abort is the pipeline's name for the signal
    input  kl_abort_t                       abort,
    /* verilator lint_on SYMRSVDWORD */
    output logic           [HARQ_SLOTS-1:0] slot_valid,
    output kl_dma_req_t                     llr_rd_req,
    output logic                            llr_rd_req_valid,
    input  logic                            llr_rd_req_ready,
    input  kl_dma_rdata_t                   llr_rd_data,
    input  logic                            llr_rd_data_valid,
    output logic                            llr_rd_data_ready,
    output kl_ctx_wr_t                      ctx_wr,
    output logic                            ctx_wr_valid,
    output kl_ctx_start_t                   ctx_start,
    output kl_cost_wr_t                     cost_wr,
    output logic                            cost_wr_valid,
    input  logic                            cost_wr_ready,
    input  logic                            cost_wr_idle,
    input  hdr_t                            cw_hdr,
    input  logic                            cw_hdr_valid,
    output logic                            cw_hdr_ready,
    input  kl_sym_beat_t                    cw_data,
    input  logic                            cw_data_valid,
    output logic                            cw_data_ready,
    output kl_dma_req_t                     enc_wr_req,
    output logic                            enc_wr_req_valid,
    input  logic                            enc_wr_req_ready,
    output kl_dma_wdata_t                   enc_wr_data,
    output logic                            enc_wr_data_valid,
    input  logic                            enc_wr_data_ready,
    input  kl_dma_wrsp_t                    enc_wr_rsp,
    input  logic                            enc_wr_rsp_valid,
    output logic                            enc_wr_rsp_ready,
    output enc_rsp_t                        enc_rsp,
    output logic                            enc_rsp_valid,
    input  logic                            enc_rsp_ready,
    output logic                            busy
);

  localparam int unsigned StageWords = MAX_BUF_LEN / LANES;
  localparam int unsigned StageWordBits = $clog2(StageWords);

  logic add_valid;
  logic [StageWordBits-1:0] add_word;
  logic [LANES-1:0] add_mask;
  kl_llr_in_t [LANES-1:0] add_llr;
  logic stage_clear;
  logic stage_idle;
  logic stage_busy;
  logic stage_rd_en;
  logic [StageWordBits-1:0] stage_rd_word;
  kl_llr_t [LANES-1:0] stage_rd_llr;
  load_req_t fetched;
  kl_status_t fetched_status;
  logic fetched_valid;
  logic fetched_ready;
  logic rx_busy;
  logic commit_busy;
  logic tx_busy;
  logic cost_busy;

  // bit and cost loads share the request port, the DMA read client and the response
  logic rx_req_valid;
  logic rx_req_ready;
  logic cost_req_valid;
  logic cost_req_ready;
  kl_dma_req_t rx_rd_req;
  logic rx_rd_req_valid;
  logic rx_rd_data_ready;
  kl_dma_req_t cost_rd_req;
  logic cost_rd_req_valid;
  logic cost_rd_data_ready;
  load_rsp_t bit_rsp;
  logic bit_rsp_valid;
  logic bit_rsp_ready;
  load_rsp_t cost_rsp;
  logic cost_rsp_valid;
  logic cost_rsp_ready;
  logic cost_rsp_pick;
  logic cost_rsp_held_q;
  kl_ctx_start_t bit_start;
  kl_ctx_start_t cost_start;
  logic cost_start_taken;

  assign load_req_ready = rx_req_ready && cost_req_ready;
  assign rx_req_valid = load_req_valid && !load_req.costs && cost_req_ready;
  assign cost_req_valid = load_req_valid && load_req.costs && rx_req_ready;

  assign llr_rd_req = cost_rd_req_valid ? cost_rd_req : rx_rd_req;
  assign llr_rd_req_valid = rx_rd_req_valid || cost_rd_req_valid;
  assign llr_rd_data_ready = rx_rd_data_ready || cost_rd_data_ready;

  // A cost response that is shown stays until taken, so the output never
  // changes under a waiting response. Otherwise the bit load goes first.
  assign cost_rsp_pick = cost_rsp_valid && (cost_rsp_held_q || !bit_rsp_valid);
  assign load_rsp = cost_rsp_pick ? cost_rsp : bit_rsp;
  assign load_rsp_valid = bit_rsp_valid || cost_rsp_valid;
  assign bit_rsp_ready = load_rsp_ready && !cost_rsp_pick;
  assign cost_rsp_ready = load_rsp_ready && cost_rsp_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cost_rsp_held_q <= 1'b0;
    end else begin
      cost_rsp_held_q <= cost_rsp_pick && !load_rsp_ready;
    end
  end

  assign ctx_start = bit_start.valid ? bit_start : cost_start;
  assign cost_start_taken = !bit_start.valid;

  kl_ratematch_rx #(
      .Cfg       (Cfg),
      .load_req_t(load_req_t)
  ) u_rx (
      .clk              (clk),
      .rst_n            (rst_n),
      .codes            (codes),
      .load_req         (load_req),
      .load_req_valid   (rx_req_valid),
      .load_req_ready   (rx_req_ready),
      .abort            (abort),
      .llr_rd_req       (rx_rd_req),
      .llr_rd_req_valid (rx_rd_req_valid),
      .llr_rd_req_ready (llr_rd_req_ready),
      .llr_rd_data      (llr_rd_data),
      .llr_rd_data_valid(llr_rd_data_valid),
      .llr_rd_data_ready(rx_rd_data_ready),
      .add_valid        (add_valid),
      .add_word         (add_word),
      .add_mask         (add_mask),
      .add_llr          (add_llr),
      .stage_clear      (stage_clear),
      .stage_idle       (stage_idle),
      .stage_busy       (stage_busy),
      .fetched          (fetched),
      .fetched_status   (fetched_status),
      .fetched_valid    (fetched_valid),
      .fetched_ready    (fetched_ready),
      .busy             (rx_busy)
  );

  kl_ratematch_staging #(
      .Cfg(Cfg)
  ) u_staging (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (stage_clear),
      .add_valid(add_valid),
      .add_word (add_word),
      .add_mask (add_mask),
      .add_llr  (add_llr),
      .idle     (stage_idle),
      .rd_en    (stage_rd_en),
      .rd_word  (stage_rd_word),
      .rd_llr   (stage_rd_llr)
  );

  kl_ratematch_softbuf #(
      .Cfg       (Cfg),
      .load_req_t(load_req_t),
      .load_rsp_t(load_rsp_t)
  ) u_softbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .codes         (codes),
      .job           (fetched),
      .job_status    (fetched_status),
      .job_valid     (fetched_valid),
      .job_ready     (fetched_ready),
      .abort         (abort),
      .slot_inv      (slot_inv),
      .slot_valid    (slot_valid),
      .stage_busy    (stage_busy),
      .stage_rd_en   (stage_rd_en),
      .stage_rd_word (stage_rd_word),
      .stage_rd_llr  (stage_rd_llr),
      .ctx_start     (bit_start),
      .ctx_wr        (ctx_wr),
      .ctx_wr_valid  (ctx_wr_valid),
      .load_rsp      (bit_rsp),
      .load_rsp_valid(bit_rsp_valid),
      .load_rsp_ready(bit_rsp_ready),
      .busy          (commit_busy)
  );

  kl_ratematch_cost #(
      .Cfg       (Cfg),
      .load_req_t(load_req_t),
      .load_rsp_t(load_rsp_t)
  ) u_cost (
      .clk            (clk),
      .rst_n          (rst_n),
      .codes          (codes),
      .job            (load_req),
      .job_valid      (cost_req_valid),
      .job_ready      (cost_req_ready),
      .abort          (abort),
      .rd_req         (cost_rd_req),
      .rd_req_valid   (cost_rd_req_valid),
      .rd_req_ready   (llr_rd_req_ready),
      .rd_data        (llr_rd_data),
      .rd_data_valid  (llr_rd_data_valid),
      .rd_data_ready  (cost_rd_data_ready),
      .ctx_start      (cost_start),
      .ctx_start_taken(cost_start_taken),
      .cost_wr        (cost_wr),
      .cost_wr_valid  (cost_wr_valid),
      .cost_wr_ready  (cost_wr_ready),
      .cost_wr_idle   (cost_wr_idle),
      .load_rsp       (cost_rsp),
      .load_rsp_valid (cost_rsp_valid),
      .load_rsp_ready (cost_rsp_ready),
      .busy           (cost_busy)
  );

  kl_ratematch_tx #(
      .Cfg      (Cfg),
      .hdr_t    (hdr_t),
      .enc_rsp_t(enc_rsp_t)
  ) u_tx (
      .clk              (clk),
      .rst_n            (rst_n),
      .codes            (codes),
      .cw_hdr           (cw_hdr),
      .cw_hdr_valid     (cw_hdr_valid),
      .cw_hdr_ready     (cw_hdr_ready),
      .cw_data          (cw_data),
      .cw_data_valid    (cw_data_valid),
      .cw_data_ready    (cw_data_ready),
      .enc_wr_req       (enc_wr_req),
      .enc_wr_req_valid (enc_wr_req_valid),
      .enc_wr_req_ready (enc_wr_req_ready),
      .enc_wr_data      (enc_wr_data),
      .enc_wr_data_valid(enc_wr_data_valid),
      .enc_wr_data_ready(enc_wr_data_ready),
      .enc_wr_rsp       (enc_wr_rsp),
      .enc_wr_rsp_valid (enc_wr_rsp_valid),
      .enc_wr_rsp_ready (enc_wr_rsp_ready),
      .enc_rsp          (enc_rsp),
      .enc_rsp_valid    (enc_rsp_valid),
      .enc_rsp_ready    (enc_rsp_ready),
      .busy             (tx_busy)
  );

  assign busy = rx_busy || commit_busy || tx_busy || cost_busy;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n) !(rx_rd_req_valid && cost_rd_req_valid))
  else $error("kl_ratematch: bit and cost loads both request the DMA");

  assert property (@(posedge clk) disable iff (!rst_n) !(rx_rd_data_ready && cost_rd_data_ready))
  else $error("kl_ratematch: bit and cost loads both take the read stream");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
