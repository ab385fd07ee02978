// LLR fetch of the receive path. The byte stream runs through buffer positions
// k0, k0 + 1 and on, wrapping at L, so we cut it at word ends and at the wrap
// and add each piece into one staging word under a lane mask. A ring of two
// beats holds the bytes not yet placed. The fill waits until the commit stage has
// read the previous job out of the staging buffer.
module kl_ratematch_rx
  import kl_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter type load_req_t = kl_load_req_t,
    localparam int unsigned StageWords = MAX_BUF_LEN / LANES,
    localparam int unsigned StageWordBits = $clog2(StageWords)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  kl_code_table_t                     codes,
    input  load_req_t                          load_req,
    input  logic                               load_req_valid,
    output logic                               load_req_ready,
    /* verilator lint_off SYMRSVDWORD */  // abort is the pipeline's name for the signal
    input  kl_abort_t                          abort,
    /* verilator lint_on SYMRSVDWORD */
    output kl_dma_req_t                        llr_rd_req,
    output logic                               llr_rd_req_valid,
    input  logic                               llr_rd_req_ready,
    input  kl_dma_rdata_t                      llr_rd_data,
    input  logic                               llr_rd_data_valid,
    output logic                               llr_rd_data_ready,
    output logic                               add_valid,
    output logic           [StageWordBits-1:0] add_word,
    output logic           [        LANES-1:0] add_mask,
    output kl_llr_in_t     [        LANES-1:0] add_llr,
    output logic                               stage_clear,
    input  logic                               stage_idle,
    input  logic                               stage_busy,
    output load_req_t                          fetched,
    output kl_status_t                         fetched_status,
    output logic                               fetched_valid,
    input  logic                               fetched_ready,
    output logic                               busy
);

  localparam int unsigned Bytes = DATA_BITS / 8;
  localparam int unsigned LaneBits = $clog2(LANES);
  localparam int unsigned CountBits = $clog2(Bytes) + 1;

  typedef enum logic [1:0] {
    IDLE,
    WAIT,
    FILL,
    HAND
  } state_t;

  state_t state_q;
  load_req_t job_q;
  logic aborted_q;
  logic failed_q;
  logic stream_done_q;
  logic req_valid_q;

  // buffer geometry of the job
  logic [StageWordBits-1:0] last_word_q;
  logic [LaneBits:0] last_lanes_q;
  logic [StageWordBits-1:0] start_word_q;
  logic [LaneBits-1:0] start_lane_q;

  // byte window, a ring of two beats
  logic [1:0][DATA_BITS-1:0] window_q;
  logic [1:0][CountBits-1:0] window_count_q;
  logic [1:0] window_valid_q;
  logic read_slot_q;
  logic write_slot_q;
  logic [LaneBits-1:0] head_q;

  // write position in the staging buffer
  logic [StageWordBits-1:0] word_q;
  logic [LaneBits-1:0] lane_q;
  logic [E_BITS-1:0] left_q;

  // placed piece, one cycle before the staging buffer
  logic piece_valid_q;
  logic [DATA_BITS-1:0] piece_q;
  logic [StageWordBits-1:0] piece_word_q;
  logic [LaneBits-1:0] piece_lane_q;
  logic [LaneBits:0] piece_need_q;

  logic accept;
  /* verilator lint_off UNUSEDSIGNAL */  // the decoder fields of the code are not needed here
  kl_code_t code;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BUF_BITS:0] length_minus_one;
  logic abort_hit;

  assign load_req_ready = state_q == IDLE;
  assign accept = load_req_valid && load_req_ready;
  assign code = codes[load_req.code];
  assign length_minus_one = code.buf_len - 1'b1;
  assign abort_hit = abort.valid && abort.job == job_q.job && state_q != IDLE;

  // next piece
  logic oldest_valid;
  logic behind_valid;
  logic [CountBits-1:0] oldest_count;
  logic [CountBits-1:0] behind_count;
  logic [CountBits:0] avail;
  logic [LaneBits:0] room_q;
  logic [LaneBits:0] next_room;
  logic [LaneBits:0] need;
  logic emit;
  logic shift;
  logic [CountBits:0] head_after;
  logic take;
  logic start_fill;
  logic fill_done;

  assign oldest_valid = window_valid_q[read_slot_q];
  assign behind_valid = window_valid_q[!read_slot_q];
  assign oldest_count = window_count_q[read_slot_q];
  assign behind_count = window_count_q[!read_slot_q];
  assign avail = (oldest_valid ? (CountBits + 1)'(oldest_count) - (CountBits + 1)'(head_q) : '0)
      + (behind_valid ? (CountBits + 1)'(behind_count) : '0);
  // the lanes left in the current word are kept in a register, off the emit path
  assign need = left_q < E_BITS'(room_q) ? (LaneBits + 1)'(left_q) : room_q;
  assign next_room = word_q + 1'b1 == last_word_q ? last_lanes_q : (LaneBits + 1)'(LANES);
  assign emit = state_q == FILL && !failed_q && left_q != '0 && avail >= (CountBits + 1)'(need);
  assign head_after = (CountBits + 1)'(head_q) + (CountBits + 1)'(need);
  assign shift = emit && oldest_valid && head_after >= (CountBits + 1)'(oldest_count);

  // A beat is taken only into a slot that is already empty, never into one that
  // this cycle's piece frees. This keeps ready off the piece decision, at the cost
  // of one idle cycle per beat while the stream is not aligned to the lanes.
  assign llr_rd_data_ready = state_q == FILL && !stream_done_q && !window_valid_q[write_slot_q];
  assign take = llr_rd_data_valid && llr_rd_data_ready;
  assign start_fill = state_q == WAIT && !stage_busy && stage_idle;
  assign fill_done = state_q == FILL && stream_done_q && (failed_q || left_q == '0)
      && !piece_valid_q && stage_idle;

  // the two beats are joined into one flat vector before the byte shift,
  // because Verilator 5.052 gets the shift of the two-dimensional array wrong
  logic [2*DATA_BITS-1:0] window_flat;

  assign window_flat = read_slot_q ? {window_q[0], window_q[1]} : {window_q[1], window_q[0]};

  // The piece registers load on every fill cycle and not on emit, so emit only
  // drives the few control registers. piece_valid_q marks the cycles that count.
  always_ff @(posedge clk) begin
    if (state_q == FILL) begin
      piece_q <= DATA_BITS'(window_flat >> (8 * head_q));
      piece_word_q <= word_q;
      piece_lane_q <= lane_q;
      piece_need_q <= need;
    end
    if (take) begin
      window_q[write_slot_q] <= llr_rd_data.data;
      window_count_q[write_slot_q] <= llr_rd_data.count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= IDLE;
      job_q <= '0;
      aborted_q <= 1'b0;
      failed_q <= 1'b0;
      stream_done_q <= 1'b0;
      req_valid_q <= 1'b0;
      last_word_q <= '0;
      last_lanes_q <= '0;
      start_word_q <= '0;
      start_lane_q <= '0;
      window_valid_q <= '0;
      read_slot_q <= 1'b0;
      write_slot_q <= 1'b0;
      head_q <= '0;
      word_q <= '0;
      lane_q <= '0;
      room_q <= '0;
      left_q <= '0;
      piece_valid_q <= 1'b0;
    end else begin
      if (abort_hit) begin
        aborted_q <= 1'b1;
      end
      if (llr_rd_req_ready) begin
        req_valid_q <= 1'b0;
      end
      piece_valid_q <= emit;

      case (state_q)
        IDLE: begin
          if (accept) begin
            state_q <= WAIT;
            job_q <= load_req;
            aborted_q <= 1'b0;
            failed_q <= 1'b0;
            stream_done_q <= 1'b0;
            req_valid_q <= 1'b1;
            last_word_q <= StageWordBits'(length_minus_one >> LaneBits);
            last_lanes_q <= (LaneBits + 1)'(length_minus_one[LaneBits-1:0]) + 1'b1;
            start_word_q <= StageWordBits'(code.k0[load_req.rv] >> LaneBits);
            start_lane_q <= code.k0[load_req.rv][LaneBits-1:0];
          end
        end
        WAIT: begin
          if (start_fill) begin
            state_q <= FILL;
            window_valid_q <= '0;
            read_slot_q <= 1'b0;
            write_slot_q <= 1'b0;
            head_q <= '0;
            word_q <= start_word_q;
            lane_q <= start_lane_q;
            room_q <= (start_word_q == last_word_q ? last_lanes_q : (LaneBits + 1)'(LANES))
                - (LaneBits + 1)'(start_lane_q);
            left_q <= job_q.e_bits;
          end
        end
        FILL: begin
          if (emit) begin
            head_q <= LaneBits'(shift ? head_after - (CountBits + 1)'(oldest_count) : head_after);
            left_q <= left_q - E_BITS'(need);
            if (need == room_q) begin
              lane_q <= '0;
              word_q <= word_q == last_word_q ? '0 : word_q + 1'b1;
              room_q <= word_q == last_word_q ? (LaneBits + 1)'(LANES) : next_room;
            end else begin
              lane_q <= lane_q + LaneBits'(need);
              room_q <= room_q - need;
            end
          end
          if (shift) begin
            window_valid_q[read_slot_q] <= 1'b0;
            read_slot_q <= !read_slot_q;
          end
          if (take) begin
            stream_done_q <= llr_rd_data.last;
            if (llr_rd_data.err) begin
              failed_q <= 1'b1;
            end else begin
              window_valid_q[write_slot_q] <= 1'b1;
              write_slot_q <= !write_slot_q;
            end
          end
          if (fill_done) begin
            state_q <= HAND;
          end
        end
        default: begin
          if (fetched_ready) begin
            state_q <= IDLE;
          end
        end
      endcase
    end
  end

  // DMA request
  always_comb begin
    llr_rd_req = '0;
    llr_rd_req.addr = job_q.in_addr;
    llr_rd_req.len = DMA_LEN_BITS'(job_q.e_bits);
    llr_rd_req.job = job_q.job;
  end

  assign llr_rd_req_valid = req_valid_q;

  // piece to the staging buffer, rotated to its first lane
  logic [2*DATA_BITS-1:0] doubled;
  /* verilator lint_off UNUSEDSIGNAL */  // bits 7:6 of an input LLR byte are ignored
  logic [  DATA_BITS-1:0] rotated;
  /* verilator lint_on UNUSEDSIGNAL */

  assign doubled   = {piece_q, piece_q};
  assign rotated   = doubled[8*(LANES-int'(piece_lane_q))+:DATA_BITS];
  assign add_valid = piece_valid_q;
  assign add_word  = piece_word_q;
  assign add_mask  = LANES'(((2 * LANES)'(1) << piece_need_q) - 1'b1) << piece_lane_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign add_llr[lane] = rotated[8*lane+:LLR_IN_BITS];
  end

  assign stage_clear = start_fill;

  // hand-over to the commit stage
  assign fetched = job_q;
  assign fetched_valid = state_q == HAND;

  always_comb begin
    if (aborted_q || abort_hit) begin
      fetched_status = KL_ST_ABORTED;
    end else if (failed_q) begin
      fetched_status = KL_ST_READ_ERR;
    end else begin
      fetched_status = KL_ST_OK;
    end
  end

  assign busy = state_q != IDLE || req_valid_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_rd_req_valid && !llr_rd_req_ready |=> llr_rd_req_valid && $stable(
      llr_rd_req
  ))
  else $error("kl_ratematch_rx: DMA request changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n) take |-> llr_rd_data.job == job_q.job)
  else $error("kl_ratematch_rx: LLR beat of job %0d, expected %0d", llr_rd_data.job, job_q.job);

  assert property (@(posedge clk) disable iff (!rst_n)
      load_req_valid && load_req_ready |-> load_req.e_bits != '0)
  else $error("kl_ratematch_rx: load of 0 bytes");

  assert property (@(posedge clk) disable iff (!rst_n)
      take && !llr_rd_data.err |-> left_q >= E_BITS'(avail) + E_BITS'(llr_rd_data.count))
  else $error("kl_ratematch_rx: the LLR stream is longer than E");

  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == FILL && stream_done_q && !failed_q && left_q != '0 |-> avail >= (CountBits + 1)'(need))
  else $error("kl_ratematch_rx: the LLR stream ended %0d bytes short", left_q);

  assert property (@(posedge clk) disable iff (!rst_n) behind_valid |-> oldest_valid)
  else $error("kl_ratematch_rx: the window holds a beat behind an empty slot");

  assert property (@(posedge clk) disable iff (!rst_n)
      fetched_valid && !fetched_ready |=> fetched_valid && $stable(
      fetched
  ))
  else $error("kl_ratematch_rx: hand-over changed before it was taken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
