// Proof harness of the T-EMS sequencer with a free accept
module kl_tems_sched_formal
  import kl_pkg::*;
  import kl_tems_pkg::*;
#(
    parameter int unsigned MaxDc = 6,
    parameter int unsigned Lead = 32
) (
    input logic               clk,
    input logic               accept,
    input logic [RW_BITS-1:0] accept_dc
);

  function automatic kl_cfg_t formal_cfg();
    kl_cfg_t cfg;
    cfg = KL_CFG;
    cfg.max_row_weight = MaxDc;
    return cfg;
  endfunction

  localparam kl_cfg_t Cfg = formal_cfg();

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  logic [(1<<RW_BITS)-1:0] fits;
  kl_tems_cmd_t cmd;

  kl_tems_sched #(
      .Cfg (Cfg),
      .Lead(Lead)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .accept   (accept),
      .accept_dc(accept_dc),
      .fits     (fits),
      .cmd      (cmd)
  );

endmodule
