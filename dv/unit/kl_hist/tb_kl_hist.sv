// Histogram unit with the number of codes and the counter width set from the testbench
module tb_kl_hist
  import kl_pkg::*;
#(
    parameter int unsigned Codes = KL_CFG.codes,
    parameter int unsigned CountBits = KL_CFG.hist_count_bits
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  kl_hist_ctrl_t               ctrl,
    input  kl_hist_event_t              hist_event,
    input  logic                        hist_event_valid,
    output logic                        hist_event_ready,
    input  logic                        clear_valid,
    input  logic            [Codes-1:0] clear_mask,
    input  kl_hist_rd_req_t             rd_req,
    input  logic                        rd_req_valid,
    output logic                        rd_req_ready,
    output kl_hist_rd_rsp_t             rd_rsp,
    output logic                        rd_rsp_valid,
    output logic                        busy
);

  function automatic kl_cfg_t bench_cfg();
    kl_cfg_t cfg;
    cfg = KL_CFG;
    cfg.codes = Codes;
    cfg.hist_count_bits = CountBits;
    return cfg;
  endfunction

  localparam kl_cfg_t Cfg = bench_cfg();

  kl_hist #(
      .Cfg(Cfg)
  ) u_hist (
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
