// Information fetch of the encoder. One DMA read per job brings the packed
// information bits, and a 3-beat to 4-line gearbox cuts them into lines of 16
// symbols. Symbols from K-S up, including the shortened ones, are written as
// 0, and lines past the end of the stream are filled up to line K/16.
module kl_enc_fetch
  import kl_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter type req_t = kl_enc_req_t,
    localparam int unsigned LineBits = LANES * GF_BITS,
    localparam int unsigned LineIndexBits = $clog2(MAX_N / LANES)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  kl_code_table_t                     codes,
    input  req_t                               enc_req,
    input  logic                               enc_req_valid,
    output logic                               enc_req_ready,
    input  logic                               buf_free,
    output kl_dma_req_t                        rd_req,
    output logic                               rd_req_valid,
    input  logic                               rd_req_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // the symbol count masks the tail, so the last beat's byte count is not needed
    input  kl_dma_rdata_t                      rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               rd_data_valid,
    output logic                               rd_data_ready,
    output logic                               wr_en,
    output logic           [LineIndexBits-1:0] wr_line,
    output logic           [     LineBits-1:0] wr_data,
    output logic                               done,
    output logic                               done_err
);

  localparam int unsigned LaneBits = $clog2(LANES);
  localparam int unsigned ChunkBits = $clog2(MAX_Z / LANES + 1);
  localparam int unsigned CarryBits = 2 * DATA_BITS - 2 * LineBits;
  localparam int unsigned PendingBits = DATA_BITS - (LineBits - CarryBits);
  localparam int unsigned LenBits = $bits(rd_req.len);

  typedef logic [LineIndexBits-1:0] line_t;
  typedef logic [SYM_IDX_BITS-1:0] sym_count_t;

  typedef enum logic [2:0] {
    FETCH_IDLE,
    FETCH_SIZE,
    FETCH_COUNT,
    FETCH_LEN,
    FETCH_BYTES,
    FETCH_REQ,
    FETCH_DATA,
    FETCH_FILL
  } fetch_state_e;

  fetch_state_e state_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the fields for the header are kept by kl_enc
  req_t req_q;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // only the dimensions of the code are needed here
  kl_code_t code;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ChunkBits-1:0] chunks_q;
  logic [COL_BITS:0] info_cols_q;
  logic [SYM_IDX_BITS-1:0] shorten_q;
  line_t lines_q;
  sym_count_t info_q;
  logic [LenBits-1:0] len_q;
  logic [1:0] phase_q;
  logic [CarryBits-1:0] carry_q;
  logic pending_q;
  logic [PendingBits-1:0] pending_data_q;
  line_t line_q;
  logic err_q;
  logic done_q;
  logic beat;
  logic [LineBits-1:0] line_data;
  logic line_write;

  if (3 * DATA_BITS != 4 * LineBits) begin : g_gearbox_check
    $error("kl_enc_fetch: the gearbox turns three DMA beats into four lines");
  end

  assign code          = codes[req_q.code];
  assign enc_req_ready = state_q == FETCH_IDLE && buf_free;
  assign rd_req_valid  = state_q == FETCH_REQ;
  assign rd_data_ready = state_q == FETCH_DATA && !pending_q;
  assign beat          = rd_data_valid && rd_data_ready;
  assign done          = done_q;
  assign done_err      = err_q;

  always_comb begin
    rd_req      = '0;
    rd_req.addr = req_q.in_addr;
    rd_req.len  = len_q;
    rd_req.job  = req_q.job;
  end

  // sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= FETCH_IDLE;
      phase_q   <= '0;
      pending_q <= 1'b0;
      line_q    <= '0;
      err_q     <= 1'b0;
      done_q    <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        FETCH_IDLE: begin
          if (enc_req_valid && enc_req_ready) begin
            state_q   <= FETCH_SIZE;
            phase_q   <= '0;
            pending_q <= 1'b0;
            line_q    <= '0;
            err_q     <= 1'b0;
          end
        end
        FETCH_SIZE: state_q <= FETCH_COUNT;
        FETCH_COUNT: state_q <= FETCH_LEN;
        FETCH_LEN: state_q <= FETCH_BYTES;
        FETCH_BYTES: state_q <= FETCH_REQ;
        FETCH_REQ: begin
          if (rd_req_ready) state_q <= FETCH_DATA;
        end
        FETCH_DATA: begin
          if (pending_q) begin
            pending_q <= 1'b0;
          end else if (beat) begin
            phase_q   <= phase_q == 2'd2 ? 2'd0 : phase_q + 1'b1;
            pending_q <= phase_q == 2'd2;
            if (rd_data.err) err_q <= 1'b1;
            if (rd_data.last) begin
              if (rd_data.err || err_q) begin
                state_q <= FETCH_IDLE;
                done_q  <= 1'b1;
              end else begin
                state_q <= FETCH_FILL;
              end
            end
          end
        end
        FETCH_FILL: begin
          if (line_q == lines_q) begin
            state_q <= FETCH_IDLE;
            done_q  <= 1'b1;
          end else if (pending_q) begin
            pending_q <= 1'b0;
          end else begin
            phase_q <= '0;
          end
        end
        default: state_q <= FETCH_IDLE;
      endcase
      if (line_write) line_q <= line_q + 1'b1;
    end
  end

  // job size
  always_ff @(posedge clk) begin
    if (enc_req_valid && enc_req_ready) req_q <= enc_req;
    if (state_q == FETCH_SIZE) begin
      chunks_q    <= ChunkBits'(code.z >> LaneBits);
      info_cols_q <= code.nb - (COL_BITS + 1)'(code.mb);
      shorten_q   <= code.shorten;
    end
    if (state_q == FETCH_COUNT) lines_q <= line_t'(info_cols_q * chunks_q);
    if (state_q == FETCH_LEN) info_q <= {lines_q, LaneBits'(0)} - shorten_q;
    if (state_q == FETCH_BYTES) len_q <= LenBits'((3 * (LenBits + 2)'(info_q) + 3) >> 2);
  end

  // gearbox
  always_ff @(posedge clk) begin
    if (beat) begin
      unique case (phase_q)
        2'd0: carry_q <= CarryBits'(rd_data.data[DATA_BITS-1:LineBits]);
        2'd1: carry_q <= rd_data.data[DATA_BITS-1:DATA_BITS-CarryBits];
        default: pending_data_q <= rd_data.data[DATA_BITS-1:DATA_BITS-PendingBits];
      endcase
    end
  end

  always_comb begin
    line_data  = '0;
    line_write = 1'b0;
    if (state_q == FETCH_DATA) begin
      if (pending_q) begin
        line_data  = LineBits'(pending_data_q);
        line_write = 1'b1;
      end else if (beat) begin
        line_write = 1'b1;
        unique case (phase_q)
          2'd0: line_data = rd_data.data[LineBits-1:0];
          2'd1: line_data = {rd_data.data[LineBits-CarryBits/2-1:0], carry_q[CarryBits/2-1:0]};
          default: line_data = {rd_data.data[LineBits-CarryBits-1:0], carry_q};
        endcase
      end
    end else if (state_q == FETCH_FILL && line_q != lines_q) begin
      line_write = 1'b1;
      if (pending_q) begin
        line_data = LineBits'(pending_data_q);
      end else if (phase_q == 2'd1) begin
        line_data = LineBits'(carry_q[CarryBits/2-1:0]);
      end else if (phase_q == 2'd2) begin
        line_data = LineBits'(carry_q);
      end
    end
  end

  // Symbols at K-S and above are 0, whatever the last byte held
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if ({line_q, LaneBits'(lane)} < info_q) begin
        wr_data[lane*GF_BITS+:GF_BITS] = line_data[lane*GF_BITS+:GF_BITS];
      end else begin
        wr_data[lane*GF_BITS+:GF_BITS] = '0;
      end
    end
  end

  assign wr_en   = line_write && line_q < lines_q;
  assign wr_line = line_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n) rd_data_valid |-> state_q == FETCH_DATA)
  else $error("kl_enc_fetch: read data outside a fetch");

  assert property (@(posedge clk) disable iff (!rst_n) beat |-> rd_data.job == req_q.job)
  else $error("kl_enc_fetch: read data of another job");

  assert property (@(posedge clk) disable iff (!rst_n) state_q == FETCH_REQ |-> info_q != '0)
  else $error("kl_enc_fetch: job without information symbols");

  assert property (@(posedge clk) disable iff (!rst_n) enc_req_valid && !enc_req_ready |=> enc_req_valid && $stable(
      enc_req
  ))
  else $error("kl_enc_fetch: request changed before it was taken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
