// Proof harness of the histogram unit, by default with two codes and narrow counters
module kl_hist_formal
  import kl_pkg::*;
#(
    parameter int unsigned Codes = 2,
    parameter int unsigned CountBits = 3
) (
    input logic                        clk,
    input kl_hist_ctrl_t               ctrl,
    input kl_hist_event_t              hist_event,
    input logic                        hist_event_valid,
    input logic                        clear_valid,
    input logic            [Codes-1:0] clear_mask,
    input kl_hist_rd_req_t             rd_req,
    input logic                        rd_req_valid
);

  function automatic kl_cfg_t formal_cfg();
    kl_cfg_t cfg;
    cfg = KL_CFG;
    cfg.codes = Codes;
    cfg.hist_count_bits = CountBits;
    return cfg;
  endfunction

  localparam kl_cfg_t Cfg = formal_cfg();

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  logic hist_event_ready;
  logic rd_req_ready;
  kl_hist_rd_rsp_t rd_rsp;
  logic rd_rsp_valid;
  logic busy;

  kl_hist #(
      .Cfg(Cfg)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl            (ctrl),
      .hist_event      (hist_event),
      .hist_event_valid(hist_event_valid),
      .hist_event_ready(hist_event_ready),
      .clear_valid     (clear_valid),
      .clear_mask      (clear_mask),
      .rd_req          (rd_req),
      .rd_req_valid    (rd_req_valid),
      .rd_req_ready    (rd_req_ready),
      .rd_rsp          (rd_rsp),
      .rd_rsp_valid    (rd_rsp_valid),
      .busy            (busy)
  );

endmodule
