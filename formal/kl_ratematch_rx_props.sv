// Checks on the LLR fetch of the receive path, bound into every kl_ratematch_rx
module kl_ratematch_rx_props
  import kl_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input kl_load_req_t  load_req,
    input logic          load_req_valid,
    input logic          load_req_ready,
    /* verilator lint_off SYMRSVDWORD */
    input kl_abort_t     abort,
    /* verilator lint_on SYMRSVDWORD */
    input kl_dma_rdata_t llr_rd_data,
    input logic          llr_rd_data_valid,
    input logic          llr_rd_data_ready,
    input kl_load_req_t  fetched,
    input kl_status_t    fetched_status,
    input logic          fetched_valid,
    input logic          fetched_ready
);

  logic accept;
  logic take;
  logic hand;

  assign accept = load_req_valid && load_req_ready;
  assign take = llr_rd_data_valid && llr_rd_data_ready;
  assign hand = fetched_valid && fetched_ready;

  // job in the fetch, and whether an error beat or an abort has hit it
  logic busy_q;
  kl_job_t job_q;
  logic read_err_q;
  logic aborted_q;
  logic abort_now;

  assign abort_now = abort.valid && abort.job == job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      job_q <= '0;
      read_err_q <= 1'b0;
      aborted_q <= 1'b0;
    end else begin
      if (busy_q && abort_now) begin
        aborted_q <= 1'b1;
      end
      if (take && llr_rd_data.err) begin
        read_err_q <= 1'b1;
      end
      if (hand) begin
        busy_q <= 1'b0;
      end
      if (accept) begin
        busy_q <= 1'b1;
        job_q <= load_req.job;
        read_err_q <= 1'b0;
        aborted_q <= 1'b0;
      end
    end
  end

  // the job goes on as OK only after a clean fetch, and a failed status names a real fault
  logic hand_ok;

  assign hand_ok = busy_q && fetched.job == job_q
      && (fetched_status == KL_ST_OK) == !(read_err_q || aborted_q || abort_now)
      && (fetched_status != KL_ST_ABORTED || aborted_q || abort_now)
      && (fetched_status != KL_ST_READ_ERR || read_err_q);

`ifdef FORMAL
  // the DMA sends beats only for the job being fetched
  env_beat: assume property (@(posedge clk) disable iff (!rst_n)
      !llr_rd_data_valid || (busy_q && llr_rd_data.job == job_q));

  rx_status: assert property (@(posedge clk) disable iff (!rst_n) !hand || hand_ok);
  rx_accept: assert property (@(posedge clk) disable iff (!rst_n) !accept || !busy_q || hand);
`else
  /* verilator lint_off SYNCASYNCNET */
  env_beat: assume property (@(posedge clk) disable iff (!rst_n)
      llr_rd_data_valid |-> busy_q && llr_rd_data.job == job_q)
  else $error("kl_ratematch_rx_props: LLR beat for job %0d outside its fetch", llr_rd_data.job);

  rx_status: assert property (@(posedge clk) disable iff (!rst_n) hand |-> hand_ok)
  else $error("kl_ratematch_rx_props: job %0d handed on with status %0d", fetched.job, fetched_status);

  rx_accept: assert property (@(posedge clk) disable iff (!rst_n) accept |-> !busy_q || hand)
  else $error("kl_ratematch_rx_props: load accepted before the last one was handed on");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

bind kl_ratematch_rx kl_ratematch_rx_props u_props (.*);
