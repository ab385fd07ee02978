// Output stage of the decoder. A finished frame's information symbols are copied from its
// decision memory into the output buffer, which frees the decoder slot and the LLR
// context at once, and then leave 16 per beat behind one unload request. An aborted
// job only sends its request.
module kl_layer_out
  import kl_pkg::*;
  import kl_layer_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter type unload_t = kl_unload_req_t
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  kl_slot_cfg_t  [DEC_SLOTS-1:0]                  slot_cfg,
    input  logic          [DEC_SLOTS-1:0]                  end_valid,
    input  kl_status_t    [DEC_SLOTS-1:0]                  end_status,
    input  logic          [DEC_SLOTS-1:0][  ITER_BITS-1:0] end_iters,
    input  logic          [DEC_SLOTS-1:0][WEIGHT_BITS-1:0] end_weight,
    output logic          [DEC_SLOTS-1:0]                  end_taken,
    output logic          [DEC_SLOTS-1:0]                  slot_release,
    output logic          [DEC_SLOTS-1:0]                  copy_rd_en,
    output kl_bank_addr_t                                  copy_rd_addr,
    input  kl_sym_t       [DEC_SLOTS-1:0][      LANES-1:0] dec_rd_data,
    output kl_ctx_free_t                                   ctx_free,
    output unload_t                                        unload_req,
    output logic                                           unload_req_valid,
    input  logic                                           unload_req_ready,
    output kl_sym_beat_t                                   unload_data,
    output logic                                           unload_data_valid,
    input  logic                                           unload_data_ready,
    output logic                                           busy
);

  localparam int unsigned BufBits = LANES * GF_BITS;
  localparam int unsigned CountBits = OUT_ADDR_BITS + 1;
  localparam int unsigned FifoDepth = 2;

  typedef enum logic [2:0] {
    OUT_IDLE,
    OUT_COPY,
    OUT_FLUSH,
    OUT_REQ,
    OUT_RELEASE
  } out_state_e;

  out_state_e state_q;
  kl_dslot_t slot_q;
  kl_dslot_t pick;
  logic pick_valid;
  logic pick_abort;
  logic take;
  logic req_free;
  /* verilator lint_off UNUSEDSIGNAL */  // the copy uses only some fields of the slot
  kl_slot_cfg_t cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [CountBits-1:0] words_q;
  logic [CountBits-1:0] read_q;
  logic [COL_BITS-1:0] col_q;
  logic [PASS_BITS-1:0] word_q;
  logic [Z_BITS-1:0] copy_z_q;
  logic [Q_BITS-1:0] copy_q_q;
  logic fill_q;
  logic [OUT_ADDR_BITS-1:0] fill_addr_q;
  kl_bank_addr_t addr;
  logic [BEAT_BITS-1:0] unused_rotation;
  logic [LANES-1:0] unused_shorten;
  logic unused;
  logic last_slot_q;

  logic full_q;
  logic [CountBits-1:0] beats_q;
  logic [CountBits-1:0] fetch_q;
  logic fetch_valid_q;
  logic fetch_last_q;
  logic [BufBits-1:0] buf_rdata;
  logic fetch;
  kl_sym_beat_t [FifoDepth-1:0] fifo_q;
  logic [1:0] fifo_count_q;

  // frame choice, alternating between the slots on a tie
  always_comb begin
    pick_valid = |end_valid;
    pick = end_valid[1] && (!end_valid[0] || !last_slot_q) ? 1'b1 : 1'b0;
    pick_abort = end_status[pick] == KL_ST_ABORTED;
  end

  assign req_free = !unload_req_valid || unload_req_ready;
  assign take = state_q == OUT_IDLE && pick_valid && (pick_abort ? req_free : !full_q);
  assign cfg = slot_cfg[slot_q];

  for (genvar slot = 0; slot < DEC_SLOTS; slot++) begin : g_slot
    assign end_taken[slot] = take && pick == DSLOT_BITS'(slot);
    assign slot_release[slot] = state_q == OUT_RELEASE && slot_q == DSLOT_BITS'(slot);
    assign copy_rd_en[slot] = state_q == OUT_COPY && slot_q == DSLOT_BITS'(slot);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_free <= '0;
    end else begin
      ctx_free.valid <= take;
      ctx_free.ctx   <= slot_cfg[pick].ctx;
    end
  end

  // copy from the decision memory
  // The copy takes its code size from registers loaded with the slot, because the slot
  // select in front of the address add misses the clock.
  kl_layer_index #(
      .Cfg(Cfg)
  ) u_index (
      .clk     (clk),
      .col     (col_q),
      .pass    (word_q),
      .shift   ('0),
      .z       (copy_z_q),
      .q       (copy_q_q),
      .k       ('0),
      .info    ('0),
      .rotation(unused_rotation),
      .addr    (addr),
      .shorten (unused_shorten)
  );

  assign copy_rd_addr = addr;
  assign unused = ^{unused_rotation, unused_shorten};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= OUT_IDLE;
      slot_q           <= '0;
      last_slot_q      <= 1'b0;
      words_q          <= '0;
      read_q           <= '0;
      col_q            <= '0;
      word_q           <= '0;
      copy_z_q         <= '0;
      copy_q_q         <= '0;
      fill_q           <= 1'b0;
      fill_addr_q      <= '0;
      unload_req_valid <= 1'b0;
      unload_req       <= '0;
    end else begin
      fill_q      <= state_q == OUT_COPY;
      fill_addr_q <= OUT_ADDR_BITS'(read_q);
      if (unload_req_ready) unload_req_valid <= 1'b0;

      case (state_q)
        OUT_IDLE: begin
          if (take) begin
            slot_q <= pick;
            last_slot_q <= pick;
            read_q <= '0;
            col_q <= '0;
            word_q <= '0;
            copy_z_q <= slot_cfg[pick].z;
            copy_q_q <= slot_cfg[pick].q;
            words_q <= CountBits'((slot_cfg[pick].info + SYM_IDX_BITS'(LANES - 1)) >> BEAT_BITS);
            if (pick_abort) begin
              state_q              <= OUT_RELEASE;
              unload_req_valid     <= 1'b1;
              unload_req.job       <= slot_cfg[pick].job;
              unload_req.out_addr  <= slot_cfg[pick].out_addr;
              unload_req.info_syms <= slot_cfg[pick].info;
              unload_req.write     <= 1'b0;
              unload_req.status    <= KL_ST_ABORTED;
              unload_req.iters     <= '0;
              unload_req.weight    <= '0;
            end else begin
              state_q <= OUT_COPY;
            end
          end
        end
        OUT_COPY: begin
          read_q <= read_q + 1'b1;
          if ({1'b0, word_q} == copy_q_q - 1'b1) begin
            word_q <= '0;
            col_q  <= col_q + 1'b1;
          end else begin
            word_q <= word_q + 1'b1;
          end
          if (read_q == words_q - 1'b1) state_q <= OUT_FLUSH;
        end
        OUT_FLUSH: state_q <= OUT_REQ;
        OUT_REQ: begin
          if (req_free) begin
            state_q              <= OUT_RELEASE;
            unload_req_valid     <= 1'b1;
            unload_req.job       <= cfg.job;
            unload_req.out_addr  <= cfg.out_addr;
            unload_req.info_syms <= cfg.info;
            unload_req.write     <= 1'b1;
            unload_req.status    <= end_status[slot_q];
            unload_req.iters     <= end_iters[slot_q];
            unload_req.weight    <= end_weight[slot_q];
          end
        end
        default:   state_q <= OUT_IDLE;
      endcase
    end
  end

  // output buffer
  kl_ram_1r1w #(
      .Cfg  (Cfg),
      .Words(OUT_WORDS),
      .Width(BufBits)
  ) u_buffer (
      .clk    (clk),
      .rd_en  (fetch),
      .rd_addr(OUT_ADDR_BITS'(fetch_q)),
      .rd_data(buf_rdata),
      .wr_en  (fill_q),
      .wr_addr(fill_addr_q),
      .wr_data(dec_rd_data[slot_q])
  );

  // data beats through a two-entry queue
  assign fetch = full_q && fetch_q != beats_q &&
      {1'b0, fifo_count_q} + 2'(fetch_valid_q) < 3'(FifoDepth);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q        <= 1'b0;
      beats_q       <= '0;
      fetch_q       <= '0;
      fetch_valid_q <= 1'b0;
      fetch_last_q  <= 1'b0;
      fifo_count_q  <= '0;
    end else begin
      logic push;
      logic pop;
      push = fetch_valid_q;
      pop  = unload_data_valid && unload_data_ready;

      if (state_q == OUT_REQ && req_free) begin
        full_q  <= 1'b1;
        beats_q <= words_q;
        fetch_q <= '0;
      end
      if (fetch) fetch_q <= fetch_q + 1'b1;
      fetch_valid_q <= fetch;
      fetch_last_q  <= fetch && fetch_q == beats_q - 1'b1;
      if (pop && fifo_q[0].last) full_q <= 1'b0;
      fifo_count_q <= fifo_count_q + 2'(push) - 2'(pop);
    end
  end

  always_ff @(posedge clk) begin
    logic pop;
    kl_sym_beat_t incoming;
    pop = unload_data_valid && unload_data_ready;
    incoming.sym = buf_rdata;
    incoming.last = fetch_last_q;
    if (pop) fifo_q[0] <= fifo_q[1];
    if (fetch_valid_q) fifo_q[fifo_count_q-2'(pop)] <= incoming;
  end

  assign unload_data = fifo_q[0];
  assign unload_data_valid = fifo_count_q != '0;
  assign busy = state_q != OUT_IDLE || full_q || unload_req_valid;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n) unload_req_valid && !unload_req_ready |=>
      unload_req_valid && $stable(
      unload_req
  ))
  else $error("kl_layer_out: unload request changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) unload_data_valid && !unload_data_ready |=>
      unload_data_valid && $stable(
      unload_data
  ))
  else $error("kl_layer_out: unload data changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) fifo_count_q <= 2'(FifoDepth))
  else $error("kl_layer_out: beat queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) fetch_valid_q |-> fifo_count_q < 2'(FifoDepth) ||
      (unload_data_valid && unload_data_ready))
  else $error("kl_layer_out: beat queue full on a read");

  assert property (@(posedge clk) disable iff (!rst_n) state_q == OUT_COPY |-> words_q != '0)
  else $error("kl_layer_out: copy of a frame without information symbols");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
