// Systematic encoder. Jobs go through three stages in order, the fetch of the
// information bits, the parity computation and the codeword output, and each
// stage owns one of two codeword buffers at a time. The fetch of the next job
// therefore runs while the current one computes and streams out. A job whose
// fetch failed skips the computation and leaves with err set and no data.
module kl_enc
  import kl_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter type req_t = kl_enc_req_t,
    parameter type hdr_t = kl_cw_hdr_t
) (
    input  logic           clk,
    input  logic           rst_n,
    input  kl_code_table_t codes,
    output kl_entry_req_t  entry_req,
    output logic           entry_req_valid,
    input  logic           entry_req_ready,
    input  kl_entry_rsp_t  entry_rsp,
    input  logic           entry_rsp_valid,
    input  req_t           enc_req,
    input  logic           enc_req_valid,
    output logic           enc_req_ready,
    output kl_dma_req_t    rd_req,
    output logic           rd_req_valid,
    input  logic           rd_req_ready,
    input  kl_dma_rdata_t  rd_data,
    input  logic           rd_data_valid,
    output logic           rd_data_ready,
    output hdr_t           cw_hdr,
    output logic           cw_hdr_valid,
    input  logic           cw_hdr_ready,
    output kl_sym_beat_t   cw_data,
    output logic           cw_data_valid,
    input  logic           cw_data_ready
);

  localparam int unsigned Buffers = 2;
  localparam int unsigned Lines = MAX_N / LANES;
  localparam int unsigned LineBits = LANES * GF_BITS;
  localparam int unsigned LineIndexBits = $clog2(Lines);
  localparam int unsigned LaneBits = $clog2(LANES);

  typedef logic [LineIndexBits-1:0] line_t;
  typedef logic [LineBits-1:0] line_data_t;
  typedef line_data_t [Lines-1:0] buffer_t;

  function automatic line_data_t read_line(buffer_t lines, line_t index);
    return index < line_t'(Lines) ? lines[index] : '0;
  endfunction

  typedef enum logic [1:0] {
    BUF_FREE,
    BUF_FETCH,
    BUF_FILLED,
    BUF_CODED
  } buf_state_e;

  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_HDR,
    OUT_DATA
  } out_state_e;

  buf_state_e [Buffers-1:0] buf_state_q;
  req_t rec_req_q[Buffers];
  logic [Buffers-1:0] rec_err_q;
  logic fetch_ptr_q;
  logic core_ptr_q;
  logic out_ptr_q;
  buffer_t [Buffers-1:0] line_q;
  logic [Buffers-1:0] wr_en_q;
  line_t [Buffers-1:0] wr_line_q;
  line_data_t [Buffers-1:0] wr_data_q;

  logic accept;
  logic fetch_done;
  logic fetch_err;
  logic fetch_wr_en;
  line_t fetch_wr_line;
  logic [LineBits-1:0] fetch_wr_data;

  logic core_idle;
  logic core_ready;
  logic core_skip;
  logic core_start;
  logic core_done;
  line_t core_rd_line0;
  line_t core_rd_line1;
  logic core_wr_en;
  line_t core_wr_line;
  logic [LineBits-1:0] core_wr_data;

  out_state_e out_state_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the input address is only needed by the fetch
  req_t out_req;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // only the dimensions of the code are needed here
  kl_code_t out_code;
  /* verilator lint_on UNUSEDSIGNAL */
  line_t out_lines_q;
  line_t out_line_q;
  logic out_issue;
  logic out_finish;

  // stages
  kl_enc_fetch #(
      .Cfg  (Cfg),
      .req_t(req_t)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .codes        (codes),
      .enc_req      (enc_req),
      .enc_req_valid(enc_req_valid),
      .enc_req_ready(enc_req_ready),
      .buf_free     (buf_state_q[fetch_ptr_q] == BUF_FREE),
      .rd_req       (rd_req),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_data      (rd_data),
      .rd_data_valid(rd_data_valid),
      .rd_data_ready(rd_data_ready),
      .wr_en        (fetch_wr_en),
      .wr_line      (fetch_wr_line),
      .wr_data      (fetch_wr_data),
      .done         (fetch_done),
      .done_err     (fetch_err)
  );

  assign accept     = enc_req_valid && enc_req_ready;
  assign core_ready = core_idle && buf_state_q[core_ptr_q] == BUF_FILLED;
  assign core_skip  = core_ready && rec_err_q[core_ptr_q];
  assign core_start = core_ready && !rec_err_q[core_ptr_q];

  kl_enc_core #(
      .Cfg(Cfg)
  ) u_core (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (core_start),
      .start_code     (rec_req_q[core_ptr_q].code),
      .codes          (codes),
      .idle           (core_idle),
      .done           (core_done),
      .entry_req      (entry_req),
      .entry_req_valid(entry_req_valid),
      .entry_req_ready(entry_req_ready),
      .entry_rsp      (entry_rsp),
      .entry_rsp_valid(entry_rsp_valid),
      .rd_line0       (core_rd_line0),
      .rd_line1       (core_rd_line1),
      .rd_data0       (read_line(line_q[core_ptr_q], core_rd_line0)),
      .rd_data1       (read_line(line_q[core_ptr_q], core_rd_line1)),
      .wr_en          (core_wr_en),
      .wr_line        (core_wr_line),
      .wr_data        (core_wr_data)
  );

  // The writes are registered per buffer first, which keeps the stage pointers off the buffers' enables
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_q <= '0;
    end else begin
      for (int buffer = 0; buffer < Buffers; buffer++) begin
        wr_en_q[buffer] <= (fetch_wr_en && fetch_ptr_q == 1'(buffer)) || (core_wr_en && core_ptr_q == 1'(buffer));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int buffer = 0; buffer < Buffers; buffer++) begin
      if (core_wr_en && core_ptr_q == 1'(buffer)) begin
        wr_line_q[buffer] <= core_wr_line;
        wr_data_q[buffer] <= core_wr_data;
      end else begin
        wr_line_q[buffer] <= fetch_wr_line;
        wr_data_q[buffer] <= fetch_wr_data;
      end
    end
  end

  // Two codeword buffers in flops, 2,304 bits each
  always_ff @(posedge clk) begin
    for (int buffer = 0; buffer < Buffers; buffer++) begin
      if (wr_en_q[buffer]) line_q[buffer][wr_line_q[buffer]] <= wr_data_q[buffer];
    end
  end

  // Every buffer event needs a different state, so no two of them meet on one buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_state_q <= {Buffers{BUF_FREE}};
      fetch_ptr_q <= 1'b0;
      core_ptr_q  <= 1'b0;
      out_ptr_q   <= 1'b0;
    end else begin
      if (accept) buf_state_q[fetch_ptr_q] <= BUF_FETCH;
      if (fetch_done) begin
        buf_state_q[fetch_ptr_q] <= BUF_FILLED;
        fetch_ptr_q              <= !fetch_ptr_q;
      end
      if (core_skip || core_done) begin
        buf_state_q[core_ptr_q] <= BUF_CODED;
        core_ptr_q              <= !core_ptr_q;
      end
      if (out_finish) begin
        buf_state_q[out_ptr_q] <= BUF_FREE;
        out_ptr_q              <= !out_ptr_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) rec_req_q[fetch_ptr_q] <= enc_req;
    if (fetch_done) rec_err_q[fetch_ptr_q] <= fetch_err;
  end

  // output
  assign out_req = rec_req_q[out_ptr_q];
  assign out_code = codes[out_req.code];
  assign out_issue = out_state_q == OUT_DATA && out_line_q != out_lines_q && (!cw_data_valid || cw_data_ready);
  assign out_finish = (out_state_q == OUT_HDR && cw_hdr_ready && rec_err_q[out_ptr_q])
      || (cw_data_valid && cw_data_ready && cw_data.last);
  assign cw_hdr_valid = out_state_q == OUT_HDR;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_state_q   <= OUT_IDLE;
      out_line_q    <= '0;
      cw_data_valid <= 1'b0;
    end else begin
      unique case (out_state_q)
        OUT_IDLE: begin
          if (buf_state_q[out_ptr_q] == BUF_CODED) out_state_q <= OUT_HDR;
        end
        OUT_HDR: begin
          if (cw_hdr_ready) out_state_q <= rec_err_q[out_ptr_q] ? OUT_IDLE : OUT_DATA;
          out_line_q <= '0;
        end
        OUT_DATA: begin
          if (out_finish) out_state_q <= OUT_IDLE;
        end
        default: out_state_q <= OUT_IDLE;
      endcase
      if (out_issue) begin
        out_line_q    <= out_line_q + 1'b1;
        cw_data_valid <= 1'b1;
      end else if (cw_data_ready) begin
        cw_data_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_state_q == OUT_IDLE) begin
      cw_hdr          <= '0;
      cw_hdr.job      <= out_req.job;
      cw_hdr.code     <= out_req.code;
      cw_hdr.rv       <= out_req.rv;
      cw_hdr.out_addr <= out_req.out_addr;
      cw_hdr.e_bits   <= out_req.e_bits;
      cw_hdr.err      <= rec_err_q[out_ptr_q];
      out_lines_q     <= line_t'(out_code.nb * (out_code.z >> LaneBits));
    end
    if (out_issue) begin
      cw_data.sym  <= read_line(line_q[out_ptr_q], out_line_q);
      cw_data.last <= out_line_q == out_lines_q - 1'b1;
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n) cw_hdr_valid && !cw_hdr_ready |=> cw_hdr_valid && $stable(
      cw_hdr
  ))
  else $error("kl_enc: header changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) cw_data_valid && !cw_data_ready |=> cw_data_valid && $stable(
      cw_data
  ))
  else $error("kl_enc: codeword beat changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req
  ))
  else $error("kl_enc: read request changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) fetch_wr_en && core_wr_en |-> fetch_ptr_q != core_ptr_q)
  else $error("kl_enc: fetch and parity computation write one buffer");

  assert property (@(posedge clk) disable iff (!rst_n) out_issue |-> out_lines_q <= line_t'(Lines))
  else $error("kl_enc: codeword longer than the buffer");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
