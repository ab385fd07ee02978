// Behavioral model of a one-port ASAP7 fakeram macro
module kl_fakeram_model
  import kl_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned Words = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrBits = $clog2(Words)
) (
    input  logic                clk,
    input  logic                ce_in,
    input  logic                we_in,
    input  logic [AddrBits-1:0] addr_in,
    input  logic [   Width-1:0] wd_in,
    output logic [   Width-1:0] rd_out
);

  logic [Width-1:0] mem[Words];

  // The output goes unknown after every cycle that is not a read, so a wrapper
  // that leans on the macro to hold its data fails in simulation.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) !$isunknown(ce_in))
  else $error("%m: ce_in is unknown");

  assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}))
  else $error("%m: we_in or addr_in is unknown");
`endif

endmodule
