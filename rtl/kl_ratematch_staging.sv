// Staging buffer of the receive path, L positions in words of 16 LLRs. An added
// word is read, summed with saturation at +-127 and written back two cycles
// later. A valid bit per word makes an unwritten word read as 0, so the RAM is
// never cleared.
module kl_ratematch_staging
  import kl_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned Words = MAX_BUF_LEN / LANES,
    localparam int unsigned WordBits = $clog2(Words)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      add_valid,
    input  logic       [WordBits-1:0] add_word,
    input  logic       [   LANES-1:0] add_mask,
    input  kl_llr_in_t [   LANES-1:0] add_llr,
    output logic                      idle,
    input  logic                      rd_en,
    input  logic       [WordBits-1:0] rd_word,
    output kl_llr_t    [   LANES-1:0] rd_llr
);

  localparam int unsigned Width = LANES * LLR_BITS;
  localparam int unsigned SumBits = LLR_BITS + 1;

  typedef logic signed [SumBits-1:0] sum_t;

  logic [Words-1:0] written_q;
  logic [2**WordBits-1:0] written_padded;
  logic read_written_q;

  logic s1_valid_q;
  logic [WordBits-1:0] s1_word_q;
  logic [LANES-1:0] s1_mask_q;
  kl_llr_in_t [LANES-1:0] s1_llr_q;
  logic s1_written_q;

  logic s2_valid_q;
  logic [WordBits-1:0] s2_word_q;
  kl_llr_t [LANES-1:0] s2_llr_q;

  logic [Width-1:0] ram_data;
  kl_llr_t [LANES-1:0] old_llr;
  kl_llr_t [LANES-1:0] new_llr;

  kl_ram_1r1w #(
      .Cfg  (Cfg),
      .Words(Words),
      .Width(Width)
  ) u_ram (
      .clk    (clk),
      .rd_en  (add_valid || rd_en),
      .rd_addr(add_valid ? add_word : rd_word),
      .rd_data(ram_data),
      .wr_en  (s2_valid_q),
      .wr_addr(s2_word_q),
      .wr_data(s2_llr_q)
  );

  // Valid bits are read through a copy padded with zeros to the whole index range,
  // so every index is in range and a word past the end reads as unwritten.
  assign written_padded = (2 ** WordBits)'(written_q);

  // read, add, write back
  // The fill comes back to a word one buffer lap later at the earliest, and a lap
  // is at least 13 words, so the write-back has landed and nothing is forwarded.
  assign old_llr = s1_written_q ? ram_data : '0;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_add
    sum_t sum;

    assign sum = sum_t'(old_llr[lane]) + sum_t'(s1_llr_q[lane]);

    always_comb begin
      if (!s1_mask_q[lane]) begin
        new_llr[lane] = old_llr[lane];
      end else if (sum > sum_t'(LLR_MAX)) begin
        new_llr[lane] = kl_llr_t'(LLR_MAX);
      end else if (sum < -sum_t'(LLR_MAX)) begin
        new_llr[lane] = -kl_llr_t'(LLR_MAX);
      end else begin
        new_llr[lane] = kl_llr_t'(sum);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (add_valid) begin
      s1_word_q <= add_word;
      s1_mask_q <= add_mask;
      s1_llr_q <= add_llr;
      s1_written_q <= written_padded[add_word];
    end
    if (s1_valid_q) begin
      s2_word_q <= s1_word_q;
      s2_llr_q  <= new_llr;
    end
    if (rd_en) begin
      read_written_q <= written_padded[rd_word];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      written_q  <= '0;
    end else begin
      s1_valid_q <= add_valid;
      s2_valid_q <= s1_valid_q;
      if (clear) begin
        written_q <= '0;
      end else if (s2_valid_q) begin
        written_q[s2_word_q] <= 1'b1;
      end
    end
  end

  assign idle   = !s1_valid_q && !s2_valid_q;
  assign rd_llr = read_written_q ? ram_data : '0;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n) !(add_valid && rd_en))
  else $error("kl_ratematch_staging: fill and read in the same cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      add_valid |-> !(s1_valid_q && s1_word_q == add_word) && !(s2_valid_q && s2_word_q == add_word))
  else $error("kl_ratematch_staging: word %0d added again before its write-back", add_word);

  assert property (@(posedge clk) disable iff (!rst_n) clear |-> idle && !add_valid)
  else $error("kl_ratematch_staging: clear while a write-back is pending");

  assert property (@(posedge clk) disable iff (!rst_n)
      add_valid |-> {1'b0, add_word} < (WordBits + 1)'(Words))
  else $error("kl_ratematch_staging: word %0d out of range", add_word);

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_en |-> {1'b0, rd_word} < (WordBits + 1)'(Words))
  else $error("kl_ratematch_staging: read of word %0d out of range", rd_word);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
