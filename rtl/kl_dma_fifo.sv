// Small FIFO in flops with the head always visible
module kl_dma_fifo
  import kl_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned Depth = 2,
    parameter type data_t = logic,
    localparam int unsigned PtrBits = Depth > 1 ? $clog2(Depth) : 1,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  push,
    input  data_t                 push_data,
    input  logic                  pop,
    output data_t                 head,
    output logic                  empty,
    output logic                  full,
    output logic  [CountBits-1:0] count
);

  data_t store_q[Depth];
  logic [PtrBits-1:0] read_q;
  logic [PtrBits-1:0] write_q;
  logic [CountBits-1:0] count_q;

  function automatic logic [PtrBits-1:0] next_ptr(logic [PtrBits-1:0] ptr);
    if ({1'b0, ptr} == (PtrBits + 1)'(Depth - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (push) begin
      store_q[write_q] <= push_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_q <= next_ptr(write_q);
      end
      if (pop) begin
        read_q <= next_ptr(read_q);
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // the head is found by comparison, because a pointer of PtrBits can point past Depth
  always_comb begin
    head = store_q[0];
    for (int entry = 1; entry < Depth; entry++) begin
      if (read_q == PtrBits'(entry)) begin
        head = store_q[entry];
      end
    end
  end

  assign empty = count_q == '0;
  assign full  = count_q == CountBits'(Depth);
  assign count = count_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full || pop)
  else $error("kl_dma_fifo: push into a full FIFO");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("kl_dma_fifo: pop from an empty FIFO");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
