// Behavioral model of a one-read, one-write ASAP7 fakeregfile macro
module kl_fakeregfile_model
  import kl_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned Words = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrBits = $clog2(Words)
) (
    input  logic                rclk,
    input  logic                wclk,
    input  logic                ren_in,
    input  logic [AddrBits-1:0] raddr_in,
    output logic [   Width-1:0] rdata_out,
    input  logic                wen_in,
    input  logic [AddrBits-1:0] waddr_in,
    input  logic [   Width-1:0] wdata_in,
    input  logic [   Width-1:0] wmask_in
);

  logic [Width-1:0] mem[Words];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // A read of the word being written returns the old word. The output goes
  // unknown after a cycle without a read.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge rclk) !$isunknown(ren_in))
  else $error("%m: ren_in is unknown");

  assert property (@(posedge wclk) !$isunknown(wen_in))
  else $error("%m: wen_in is unknown");
`endif

endmodule
