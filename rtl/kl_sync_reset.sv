// Reset synchronizer, asserts asynchronously and releases after two flops
module kl_sync_reset
  import kl_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  logic meta_q;
  logic sync_q;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  assign rst_n_out = sync_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks sample the asynchronous input on purpose
  assert property (@(posedge clk) !rst_n_in |-> !rst_n_out)
  else $error("kl_sync_reset: output released while the input is in reset");

  assert property (@(posedge clk) $rose(rst_n_out) |-> rst_n_in && $past(rst_n_in))
  else $error("kl_sync_reset: output released less than two cycles after the input");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
