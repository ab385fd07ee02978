// Interrupt status, coalescing of completion interrupts and the irq line
module kl_regs_irq
  import kl_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned Sources = 3,
    localparam int unsigned CountBits = 8,
    localparam int unsigned TimerBits = 16
) (
    input logic clk,
    input logic rst_n,

    input logic cpl_written,
    input logic cpl_write_err,
    input logic desc_err,

    input logic                 clear_valid,
    input logic [  Sources-1:0] clear_bits,
    input logic [  Sources-1:0] enable,
    input logic [CountBits-1:0] count_limit,
    input logic [TimerBits-1:0] timer_limit,

    output logic [Sources-1:0] status,
    output logic               irq
);

  localparam int unsigned IrqCpl = 0;
  localparam int unsigned IrqCplWriteErr = 1;
  localparam int unsigned IrqDescErr = 2;

  logic [CountBits-1:0] count_q;
  logic [CountBits-1:0] count_next;
  logic [TimerBits-1:0] elapsed_q;
  logic [TimerBits-1:0] elapsed_now;
  logic [CountBits-1:0] count_target;
  logic [TimerBits-1:0] timer_last;
  logic count_hit;
  logic timer_hit;
  logic cpl_set;
  logic [Sources-1:0] set_bits;
  logic [Sources-1:0] status_q;

  // coalescing
  assign count_target = count_limit == '0 ? CountBits'(1) : count_limit;
  assign timer_last = timer_limit - TimerBits'(1);
  assign count_next = count_q + CountBits'(cpl_written && count_q != '1);
  assign elapsed_now = count_q == '0 ? '0 : elapsed_q;
  assign count_hit = count_next != '0 && count_next >= count_target;
  assign timer_hit = timer_limit != '0 && count_next != '0 && elapsed_now >= timer_last;
  assign cpl_set = count_hit || timer_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q   <= '0;
      elapsed_q <= '0;
    end else if (cpl_set) begin
      count_q   <= '0;
      elapsed_q <= '0;
    end else begin
      count_q <= count_next;
      if (count_next != '0 && elapsed_now != '1) begin
        elapsed_q <= elapsed_now + TimerBits'(1);
      end
    end
  end

  // status, a hardware set wins over a clear in the same cycle
  always_comb begin
    set_bits = '0;
    set_bits[IrqCpl] = cpl_set;
    set_bits[IrqCplWriteErr] = cpl_write_err;
    set_bits[IrqDescErr] = desc_err;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      irq <= 1'b0;
    end else begin
      status_q <= (status_q & ~(clear_valid ? clear_bits : '0)) | set_bits;
      irq <= |(((status_q & ~(clear_valid ? clear_bits : '0)) | set_bits) & enable);
    end
  end

  assign status = status_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(status_q & $past(enable)))
  else $error("kl_regs_irq: irq does not follow the enabled status bits");

  assert property (@(posedge clk) disable iff (!rst_n) cpl_set |=> status_q[IrqCpl])
  else $error("kl_regs_irq: coalescing event lost");

  assert property (@(posedge clk) disable iff (!rst_n) cpl_set |=> count_q == '0)
  else $error("kl_regs_irq: count not cleared when CPL was set");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
