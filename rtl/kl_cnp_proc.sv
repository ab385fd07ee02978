// One check-node processor, a lane of kl_cnp. Input messages are collected beat by
// beat. The forward unit takes them through a small FIFO, the backward unit from the
// backward RAM, and the merge unit takes forward results from the merge RAM and
// backward results straight from the backward unit. Outputs leave through a shift
// register loaded from a result register or the output buffer. The scheduler's
// commands, registered here, set every step.
module kl_cnp_proc
  import kl_pkg::*;
  import kl_cnp_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG
) (
    input  logic           clk,
    input  logic           rst_n,
    input  kl_cnp_in_cmd_t in_cmd,
    input  kl_pair_t       in_pair,
    input  kl_cnp_cmd_t    cmd,
    output kl_pair_t       out_pair,
    output kl_found_t      out_found
);

  localparam int unsigned FifoBits = $clog2(FIFO_DEPTH);

  kl_cnp_cmd_t cmd_q;

  kl_pair_t [MSG_LEN-2:0] collect_q;
  kl_pairs_t msg_in;
  kl_pairs_t tail_q;

  kl_pairs_t [FIFO_DEPTH-1:0] fifo_q;
  logic [FifoBits-1:0] fifo_wr_q;
  logic [FifoBits-1:0] fifo_rd_q;
  logic [FifoBits:0] fifo_count_q;
  kl_pairs_t fifo_head;

  kl_pairs_t bwd_rd_data;
  kl_pairs_t merge_rd_data;
  logic merge_wr;
  logic [MERGE_ADDR_BITS-1:0] merge_wr_addr;
  kl_pairs_t merge_wr_data;

  kl_pairs_t fwd_u;
  kl_pairs_t fwd_v;
  kl_pairs_t bwd_v;
  kl_pairs_t merge_u;
  kl_pairs_t merge_v;
  logic fwd_done;
  logic bwd_done;
  logic merge_done;
  kl_msg_t fwd_result;
  kl_msg_t bwd_result;
  kl_msg_t merge_result;

  kl_msg_t [OUT_BUF_DEPTH-1:0] buf_q;
  kl_msg_t out_source;
  kl_msg_t out_q;

  function automatic logic [FifoBits-1:0] fifo_after(logic [FifoBits-1:0] index);
    return index == FifoBits'(FIFO_DEPTH - 1) ? '0 : index + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else begin
      cmd_q <= cmd;
    end
  end

  // Input messages are complete in the cycle of their last beat. The last message of a
  // row is kept for the first merge, which may start a few cycles after it.
  always_ff @(posedge clk) begin
    collect_q <= {in_pair, collect_q[MSG_LEN-2:1]};
    if (in_cmd.tail) tail_q <= msg_in;
  end

  assign msg_in = {in_pair, collect_q};

  // forward operand FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_q    <= '0;
      fifo_rd_q    <= '0;
      fifo_count_q <= '0;
    end else begin
      if (in_cmd.fifo_push) fifo_wr_q <= fifo_after(fifo_wr_q);
      if (cmd_q.fwd_start) fifo_rd_q <= fifo_after(fifo_rd_q);
      fifo_count_q <= fifo_count_q + (FifoBits + 1)'(in_cmd.fifo_push) -
          (FifoBits + 1)'(cmd_q.fwd_start);
    end
  end

  always_ff @(posedge clk) begin
    if (in_cmd.fifo_push) fifo_q[fifo_wr_q] <= msg_in;
  end

  assign fifo_head = fifo_q[fifo_rd_q];

  // row store
  kl_ram_1r1w #(
      .Cfg  (Cfg),
      .Words(BWD_WORDS),
      .Width(PAIRS_BITS)
  ) u_bwd_ram (
      .clk    (clk),
      .rd_en  (cmd_q.bwd_rd),
      .rd_addr(cmd_q.bwd_rd_addr),
      .rd_data(bwd_rd_data),
      .wr_en  (in_cmd.bwd_wr),
      .wr_addr(in_cmd.bwd_wr_addr),
      .wr_data(msg_in)
  );

  assign merge_wr = in_cmd.merge_wr || cmd_q.merge_wr;
  assign merge_wr_addr = in_cmd.merge_wr ? in_cmd.merge_wr_addr : cmd_q.merge_wr_addr;
  assign merge_wr_data = in_cmd.merge_wr ? msg_in : fwd_result.pair;

  kl_ram_1r1w #(
      .Cfg  (Cfg),
      .Words(MERGE_WORDS),
      .Width(PAIRS_BITS)
  ) u_merge_ram (
      .clk    (clk),
      .rd_en  (cmd_q.merge_rd),
      .rd_addr(cmd_q.merge_rd_addr),
      .rd_data(merge_rd_data),
      .wr_en  (merge_wr),
      .wr_addr(merge_wr_addr),
      .wr_data(merge_wr_data)
  );

  // operands
  assign fwd_u   = cmd_q.fwd_first ? fifo_head : fwd_result.pair;
  assign fwd_v   = cmd_q.fwd_first ? msg_in : fifo_head;
  assign bwd_v   = cmd_q.bwd_first ? msg_in : bwd_result.pair;
  assign merge_u = cmd_q.merge_u_fwd ? fwd_result.pair : merge_rd_data;

  always_comb begin
    case (cmd_q.merge_v)
      MERGE_V_IN:   merge_v = msg_in;
      MERGE_V_TAIL: merge_v = tail_q;
      default:      merge_v = bwd_result.pair;
    endcase
  end

  kl_ecn #(
      .Cfg(Cfg)
  ) u_fwd (
      .clk   (clk),
      .rst_n (rst_n),
      .start (cmd_q.fwd_start),
      .u_pair(fwd_u),
      .v_pair(fwd_v),
      .offset(cmd_q.fwd_offset),
      .done  (fwd_done),
      .result(fwd_result)
  );

  kl_ecn #(
      .Cfg(Cfg)
  ) u_bwd (
      .clk   (clk),
      .rst_n (rst_n),
      .start (cmd_q.bwd_start),
      .u_pair(bwd_rd_data),
      .v_pair(bwd_v),
      .offset(cmd_q.bwd_offset),
      .done  (bwd_done),
      .result(bwd_result)
  );

  kl_ecn #(
      .Cfg(Cfg)
  ) u_merge (
      .clk   (clk),
      .rst_n (rst_n),
      .start (cmd_q.merge_start),
      .u_pair(merge_u),
      .v_pair(merge_v),
      .offset(cmd_q.merge_offset),
      .done  (merge_done),
      .result(merge_result)
  );

  // output buffer and shift register
  always_ff @(posedge clk) begin
    if (cmd_q.buf_wr_merge) buf_q[cmd_q.buf_merge_entry] <= merge_result;
    if (cmd_q.buf_wr_bwd) buf_q[cmd_q.buf_bwd_entry] <= bwd_result;
  end

  always_comb begin
    case (cmd_q.out_src)
      OUT_FWD:   out_source = fwd_result;
      OUT_MERGE: out_source = merge_result;
      default:   out_source = buf_q[cmd_q.out_entry];
    endcase
  end

  always_ff @(posedge clk) begin
    if (cmd_q.out_load) begin
      out_q <= out_source;
    end else begin
      out_q.pair <= {out_q.pair[MSG_LEN-1], out_q.pair[MSG_LEN-1:1]};
    end
  end

  assign out_pair  = out_q.pair[0];
  assign out_found = out_q.found;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  // The checks skip time zero, where a random start state can show a clock edge before the
  // testbench has lowered rst_n.
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cmd_q.fwd_start |-> fifo_count_q != '0)
  else $error("kl_cnp_proc: forward FIFO underflow");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    in_cmd.fifo_push && !cmd_q.fwd_start |-> fifo_count_q < (FifoBits + 1)'(FIFO_DEPTH))
  else $error("kl_cnp_proc: forward FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !(in_cmd.merge_wr && cmd_q.merge_wr))
  else $error("kl_cnp_proc: two writes to the merge RAM in one cycle");

  // Results are stored in the cycle they appear, b_1 one cycle later when it comes with out_1.
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cmd_q.merge_wr |-> fwd_done)
  else $error("kl_cnp_proc: forward result stored outside its write cycle");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cmd_q.buf_wr_merge |-> merge_done)
  else $error("kl_cnp_proc: merge result stored outside its write cycle");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cmd_q.buf_wr_bwd |-> bwd_done || $past(
      bwd_done
  ))
  else $error("kl_cnp_proc: backward result stored outside its write cycle");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cmd_q.out_load |=> kl_msg_ok(
      out_q
  ) && out_q.pair[0].cost == '0)
  else $error("kl_cnp_proc: output message breaks the message rules");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
