// Transmit path of the rate matcher. The codeword goes into 16 symbol banks in
// circular-buffer order, buffer symbol u in bank u mod 16, and symbols 0 to 15
// are copied once more behind the end. A 96-bit output piece then never wraps,
// and the next one starts 16 symbols later with the same bit offset.
module kl_ratematch_tx
  import kl_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter type hdr_t = kl_cw_hdr_t,
    parameter type enc_rsp_t = kl_enc_rsp_t
) (
    input  logic           clk,
    input  logic           rst_n,
    input  kl_code_table_t codes,
    input  hdr_t           cw_hdr,
    input  logic           cw_hdr_valid,
    output logic           cw_hdr_ready,
    input  kl_sym_beat_t   cw_data,
    input  logic           cw_data_valid,
    output logic           cw_data_ready,
    output kl_dma_req_t    enc_wr_req,
    output logic           enc_wr_req_valid,
    input  logic           enc_wr_req_ready,
    output kl_dma_wdata_t  enc_wr_data,
    output logic           enc_wr_data_valid,
    input  logic           enc_wr_data_ready,
    input  kl_dma_wrsp_t   enc_wr_rsp,
    input  logic           enc_wr_rsp_valid,
    output logic           enc_wr_rsp_ready,
    output enc_rsp_t       enc_rsp,
    output logic           enc_rsp_valid,
    input  logic           enc_rsp_ready,
    output logic           busy
);

  localparam int unsigned BankWords = MAX_N / LANES + 2;
  localparam int unsigned BankBits = $clog2(BankWords);
  localparam int unsigned LaneBits = $clog2(LANES);
  localparam int unsigned SymBits = SYM_IDX_BITS + 1;
  localparam int unsigned PieceBits = LANES * GF_BITS;
  localparam int unsigned BeatCountBits = E_BITS - $clog2(DATA_BITS) + 1;
  localparam int unsigned PendingDepth = 2;
  // 2731 / 2^14 is 1/6 closely enough for every k0 below 4096
  localparam int unsigned SixthMul = 2731;
  localparam int unsigned SixthShift = 14;

  typedef logic [SymBits-1:0] sym_idx_t;

  typedef enum logic [2:0] {
    IDLE,
    SETUP,
    LOAD,
    COPY_READ,
    COPY_WRITE,
    SEND_LOW,
    SEND_HIGH,
    SEND_FORM
  } state_t;

  typedef struct packed {
    kl_job_t job;
    logic    wait_write;
  } pending_t;

  state_t state_q;
  /* verilator lint_off UNUSEDSIGNAL */  // err only matters at the header
  hdr_t hdr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic done;
  logic req_valid_q;

  // code geometry, in symbols
  sym_idx_t punct_q;
  sym_idx_t short_end_q;
  sym_idx_t parity_shift_q;
  sym_idx_t buf_syms_q;
  logic [LaneBits:0] beats_q;
  logic [LaneBits:0] info_beats_q;
  logic [LaneBits:0] beat_q;

  // output position
  sym_idx_t u_q;
  logic [2:0] bit_q;
  logic [E_BITS-1:0] bits_left_q;
  logic [BeatCountBits-1:0] beats_left_q;
  logic [DATA_BITS-1:0] last_mask_q;
  logic more_q;
  logic [LaneBits-1:0] fetch_turn_q;
  kl_sym_t [LANES-1:0] low_q;

  // packing
  logic [DATA_BITS-1:0] packed_beat;
  logic packed_valid;
  kl_dma_wdata_t out_beat;
  logic out_empty;
  logic out_full;

  // symbol banks
  logic [LANES-1:0] bank_wr_en;
  logic [LANES-1:0][BankBits-1:0] bank_wr_addr;
  kl_sym_t [LANES-1:0] bank_wr_data;
  logic bank_rd_en;
  logic [LANES-1:0][BankBits-1:0] bank_rd_addr;
  kl_sym_t [LANES-1:0] bank_rd_data;

  for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
    kl_ram_1r1w #(
        .Cfg  (Cfg),
        .Words(BankWords),
        .Width(GF_BITS)
    ) u_bank (
        .clk    (clk),
        .rd_en  (bank_rd_en),
        .rd_addr(bank_rd_addr[bank]),
        .rd_data(bank_rd_data[bank]),
        .wr_en  (bank_wr_en[bank]),
        .wr_addr(bank_wr_addr[bank]),
        .wr_data(bank_wr_data[bank])
    );
  end

  // header intake and the response queue
  pending_t pending_head;
  pending_t pending_new;
  logic pending_empty;
  logic pending_full;
  logic pending_pop;
  logic hdr_fire;
  /* verilator lint_off UNUSEDSIGNAL */  // the decoder fields of the code are not needed here
  kl_code_t code_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cw_hdr_ready = state_q == IDLE && !pending_full && done;
  assign hdr_fire = cw_hdr_valid && cw_hdr_ready;
  assign pending_new.job = cw_hdr.job;
  assign pending_new.wait_write = !cw_hdr.err;

  // the code entry is taken into a register first, so the geometry arithmetic
  // starts from a flop and not from the code table's input port
  always_ff @(posedge clk) begin
    if (hdr_fire) begin
      code_q <= codes[cw_hdr.code];
    end
  end

  kl_dma_fifo #(
      .Cfg   (Cfg),
      .Depth (PendingDepth),
      .data_t(pending_t)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (hdr_fire),
      .push_data(pending_new),
      .pop      (pending_pop),
      .head     (pending_head),
      .empty    (pending_empty),
      .full     (pending_full),
      /* verilator lint_off PINCONNECTEMPTY */  // empty and full are enough here
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // codeword intake: beat q holds VNs 16q..16q+15, shifted down by P (or P+S past K)
  // the write pattern of a beat is prepared one beat ahead, off the bank write path
  logic take;
  logic [LaneBits-1:0] load_turn_q;
  logic [BankBits-1:0] load_base_q;
  logic [LANES-1:0] load_keep_q;
  logic [LaneBits:0] next_beat;
  logic next_info;
  sym_idx_t next_shift;
  sym_idx_t next_vn;
  logic [LANES-1:0] next_keep;
  sym_idx_t first_short_end;
  logic [LANES-1:0] first_keep;

  assign cw_data_ready = state_q == LOAD;
  assign take = cw_data_valid && cw_data_ready;
  assign next_beat = beat_q + 1'b1;
  assign next_info = next_beat < info_beats_q;
  assign next_shift = next_info ? punct_q : parity_shift_q;
  assign next_vn = sym_idx_t'(next_beat) << LaneBits;
  assign first_short_end = (sym_idx_t'(code_q.nb) - sym_idx_t'(code_q.mb)) * sym_idx_t'(code_q.z)
      - sym_idx_t'(code_q.shorten);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_keep
    assign next_keep[lane] = !next_info || (next_vn + sym_idx_t'(lane) >= punct_q
        && next_vn + sym_idx_t'(lane) < short_end_q);
    assign first_keep[lane] = sym_idx_t'(lane) >= sym_idx_t'(code_q.punct)
        && sym_idx_t'(lane) < first_short_end;
  end

  // fetch of 16 buffer symbols from start, rotated back into order a cycle later
  sym_idx_t fetch_start;
  sym_idx_t u_next;
  // Both are registered from the piece start. u_next_q is only read in SEND_FORM, two
  // cycles after u_q last moved, and u_high_q takes the new start when u_q moves.
  sym_idx_t u_high_q;
  sym_idx_t u_next_q;
  logic fetch;
  logic push;
  logic [BUF_BITS-1:0] k0_q;
  logic [SymBits+SixthShift-1:0] sixth_q;
  logic form_ok;
  logic piece_valid_q;
  logic [PieceBits-1:0] piece_q;
  logic pop;

  assign u_next = u_q + sym_idx_t'(LANES) >= buf_syms_q ? u_q + sym_idx_t'(LANES) - buf_syms_q
      : u_q + sym_idx_t'(LANES);

  always_comb begin
    fetch = 1'b0;
    fetch_start = u_q;
    case (state_q)
      SEND_LOW: begin
        fetch = 1'b1;
      end
      SEND_HIGH: begin
        fetch = 1'b1;
        fetch_start = u_high_q;
      end
      SEND_FORM: begin
        fetch = form_ok && more_q;
        fetch_start = u_next_q;
      end
      default: begin
      end
    endcase
  end

  kl_sym_t [LANES-1:0] fetched;

  always_comb begin
    for (int symbol = 0; symbol < LANES; symbol++) begin
      fetched[symbol] = bank_rd_data[LaneBits'(symbol)+fetch_turn_q];
    end
  end

  always_comb begin
    bank_rd_en = 1'b0;
    bank_wr_en = '0;
    for (int bank = 0; bank < LANES; bank++) begin
      logic [  LaneBits:0] sum;
      logic [LaneBits-1:0] lane;
      sum = (LaneBits + 1)'(bank) + (LaneBits + 1)'(load_turn_q);
      lane = LaneBits'(sum);
      bank_rd_addr[bank] = '0;
      bank_wr_addr[bank] = load_base_q - BankBits'(sum[LaneBits]);
      bank_wr_data[bank] = cw_data.sym[lane];
      case (state_q)
        LOAD: begin
          bank_wr_en[bank] = take && load_keep_q[lane];
        end
        COPY_READ: begin
          bank_rd_en = 1'b1;
        end
        COPY_WRITE: begin
          bank_wr_en[bank] = 1'b1;
          bank_wr_addr[bank] = BankBits'(buf_syms_q >> LaneBits)
              + BankBits'(LaneBits'(bank) < buf_syms_q[LaneBits-1:0]);
          bank_wr_data[bank] = bank_rd_data[LaneBits'(bank)-buf_syms_q[LaneBits-1:0]];
        end
        default: begin
          bank_rd_en = fetch;
          bank_rd_addr[bank] = BankBits'(fetch_start >> LaneBits)
              + BankBits'(LaneBits'(bank) < fetch_start[LaneBits-1:0]);
        end
      endcase
    end
  end

  // 96 output bits from 17 symbols
  logic [PieceBits+GF_BITS-1:0] symbols;
  logic [PieceBits-1:0] piece;

  assign symbols = {fetched[0], low_q};
  assign piece   = PieceBits'(symbols >> bit_q);

  // packing into beats
  logic final_beat;
  logic out_free;
  logic push_ready;
  logic form;

  // a formed piece waits in its own register, off the path from the banks to the packing
  kl_pack_bytes #(
      .Cfg      (Cfg),
      .PieceBits(PieceBits),
      .BeatBits (DATA_BITS)
  ) u_pack (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (state_q == SETUP),
      .piece_valid(piece_valid_q),
      .piece_ready(push_ready),
      .piece      (piece_q),
      .flush      (state_q == IDLE && !piece_valid_q),
      .beat_valid (packed_valid),
      .beat_ready (out_free && beats_left_q != '0),
      .beat       (packed_beat)
  );

  assign final_beat = beats_left_q == BeatCountBits'(1);
  // two beats of output room, so a beat leaves without waiting on the DMA's ready
  assign out_free = !out_full;
  assign pop = packed_valid && out_free && beats_left_q != '0;
  assign push = piece_valid_q && push_ready;
  assign form = state_q == SEND_FORM && form_ok;
  assign form_ok = !piece_valid_q || push;
  assign done = beats_left_q == '0 && out_empty && !piece_valid_q;

  always_ff @(posedge clk) begin
    if (state_q == SEND_HIGH) begin
      low_q <= fetched;
    end
    if (fetch) begin
      fetch_turn_q <= fetch_start[LaneBits-1:0];
    end
    u_high_q <= (state_q == SEND_FORM && form_ok ? u_next_q : u_q) + sym_idx_t'(LANES);
    u_next_q <= u_next;
    if (form) begin
      piece_q <= piece;
    end
    if (hdr_fire) begin
      k0_q <= codes[cw_hdr.code].k0[cw_hdr.rv];
    end
    if (state_q == SETUP) begin
      sixth_q <= (SymBits + SixthShift)'(k0_q) * (SymBits + SixthShift)'(SixthMul);
    end
  end


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= IDLE;
      hdr_q <= '0;
      req_valid_q <= 1'b0;
      punct_q <= '0;
      short_end_q <= '0;
      parity_shift_q <= '0;
      buf_syms_q <= '0;
      beats_q <= '0;
      info_beats_q <= '0;
      beat_q <= '0;
      load_turn_q <= '0;
      load_base_q <= '0;
      load_keep_q <= '0;
      u_q <= '0;
      bit_q <= '0;
      piece_valid_q <= 1'b0;
      bits_left_q <= '0;
      beats_left_q <= '0;
      last_mask_q <= '0;
      more_q <= 1'b0;
    end else begin
      if (enc_wr_req_ready) begin
        req_valid_q <= 1'b0;
      end
      if (pop) begin
        beats_left_q <= beats_left_q - 1'b1;
      end
      if (state_q == SEND_FORM && form_ok) begin
        piece_valid_q <= 1'b1;
      end else if (push) begin
        piece_valid_q <= 1'b0;
      end

      case (state_q)
        IDLE: begin
          if (hdr_fire && !cw_hdr.err) begin
            state_q <= SETUP;
            hdr_q <= cw_hdr;
            req_valid_q <= 1'b1;
          end
        end
        SETUP: begin
          state_q <= LOAD;
          load_turn_q <= code_q.punct[LaneBits-1:0];
          load_base_q <= -BankBits'(code_q.punct >> LaneBits);
          load_keep_q <= first_keep;
          punct_q <= sym_idx_t'(code_q.punct);
          short_end_q <= (sym_idx_t'(code_q.nb) - sym_idx_t'(code_q.mb)) * sym_idx_t'(code_q.z)
              - sym_idx_t'(code_q.shorten);
          parity_shift_q <= sym_idx_t'(code_q.punct) + sym_idx_t'(code_q.shorten);
          buf_syms_q <= sym_idx_t'(code_q.nb) * sym_idx_t'(code_q.z) - sym_idx_t'(code_q.punct)
              - sym_idx_t'(code_q.shorten);
          beats_q <= (LaneBits + 1)'(sym_idx_t'(code_q.nb) * (sym_idx_t'(code_q.z) >> LaneBits));
          info_beats_q <= (LaneBits + 1)'((sym_idx_t'(code_q.nb) - sym_idx_t'(code_q.mb))
              * (sym_idx_t'(code_q.z) >> LaneBits));
          beat_q <= '0;
          bits_left_q <= hdr_q.e_bits;
          beats_left_q <= BeatCountBits'((hdr_q.e_bits + E_BITS'(DATA_BITS - 1)) >> $clog2(
              DATA_BITS
          ));
          last_mask_q <= hdr_q.e_bits[$clog2(
              DATA_BITS
          )-1:0] == '0 ? '1 : ~('1 << hdr_q.e_bits[$clog2(
              DATA_BITS
          )-1:0]);
        end
        LOAD: begin
          if (take) begin
            beat_q <= next_beat;
            load_turn_q <= next_shift[LaneBits-1:0];
            load_base_q <= BankBits'(next_beat) - BankBits'(next_shift >> LaneBits);
            load_keep_q <= next_keep;
            if (beat_q == beats_q - 1'b1) begin
              state_q <= COPY_READ;
            end
          end
        end
        COPY_READ: begin
          state_q <= COPY_WRITE;
          u_q <= sym_idx_t'(sixth_q >> SixthShift);
          bit_q <= 3'(k0_q - BUF_BITS'(GF_BITS) * BUF_BITS'(sixth_q >> SixthShift));
        end
        COPY_WRITE: begin
          state_q <= SEND_LOW;
        end
        SEND_LOW: begin
          state_q <= SEND_HIGH;
        end
        SEND_HIGH: begin
          state_q <= SEND_FORM;
          more_q  <= bits_left_q > E_BITS'(PieceBits);
        end
        default: begin
          if (form_ok) begin
            u_q <= u_next_q;
            bits_left_q <= more_q ? bits_left_q - E_BITS'(PieceBits) : '0;
            state_q <= more_q ? SEND_HIGH : IDLE;
          end
        end
      endcase
    end
  end

  // DMA request and data
  always_comb begin
    enc_wr_req = '0;
    enc_wr_req.addr = hdr_q.out_addr;
    enc_wr_req.len = (DMA_LEN_BITS'(hdr_q.e_bits) + DMA_LEN_BITS'(7)) >> 3;
    enc_wr_req.job = hdr_q.job;
  end

  assign enc_wr_req_valid = req_valid_q;
  assign out_beat.data = final_beat ? packed_beat & last_mask_q : packed_beat;
  assign out_beat.last = final_beat;

  kl_dma_fifo #(
      .Cfg   (Cfg),
      .Depth (2),
      .data_t(kl_dma_wdata_t)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (pop),
      .push_data(out_beat),
      .pop      (enc_wr_data_valid && enc_wr_data_ready),
      .head     (enc_wr_data),
      .empty    (out_empty),
      .full     (out_full),
      /* verilator lint_off PINCONNECTEMPTY */  // empty and full are enough here
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign enc_wr_data_valid = !out_empty;

  // responses in header order
  logic rsp_valid_q;
  enc_rsp_t rsp_q;
  logic rsp_load;

  // ready comes from registers only, so it never waits on the DMA's valid
  assign enc_wr_rsp_ready = !pending_empty && pending_head.wait_write && !rsp_valid_q;
  assign rsp_load = !pending_empty && !rsp_valid_q && (!pending_head.wait_write || enc_wr_rsp_valid);
  assign pending_pop = rsp_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      if (enc_rsp_ready) begin
        rsp_valid_q <= 1'b0;
      end
      if (rsp_load) begin
        rsp_valid_q <= 1'b1;
        rsp_q.job   <= pending_head.job;
        if (!pending_head.wait_write) begin
          rsp_q.status <= KL_ST_READ_ERR;
        end else if (enc_wr_rsp.err) begin
          rsp_q.status <= KL_ST_WRITE_ERR;
        end else begin
          rsp_q.status <= KL_ST_OK;
        end
      end
    end
  end

  assign enc_rsp = rsp_q;
  assign enc_rsp_valid = rsp_valid_q;
  assign busy = state_q != IDLE || !done || req_valid_q || !pending_empty || rsp_valid_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_wr_req_valid && !enc_wr_req_ready |=> enc_wr_req_valid && $stable(
      enc_wr_req
  ))
  else $error("kl_ratematch_tx: DMA request changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      enc_wr_data_valid && !enc_wr_data_ready |=> enc_wr_data_valid && $stable(
      enc_wr_data
  ))
  else $error("kl_ratematch_tx: DMA data changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      enc_rsp_valid && !enc_rsp_ready |=> enc_rsp_valid && $stable(
      enc_rsp
  ))
  else $error("kl_ratematch_tx: response changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> cw_data.last == (beat_q == beats_q - 1'b1))
  else $error("kl_ratematch_tx: codeword last flag on beat %0d", beat_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      enc_wr_rsp_ready && enc_wr_rsp_valid |-> enc_wr_rsp.job == pending_head.job)
  else
    $error(
        "kl_ratematch_tx: write response for job %0d, expected %0d",
        enc_wr_rsp.job,
        pending_head.job
    );

  assert property (@(posedge clk) disable iff (!rst_n) hdr_fire |-> done)
  else $error("kl_ratematch_tx: new header while the last beats of the previous one are out");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
