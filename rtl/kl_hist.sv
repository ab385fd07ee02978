// Decode outcome histograms. The counters sit two to a RAM word and every change is a
// read-modify-write through one three-stage pipeline (issue, data, write), with the last two
// writes forwarded into the data stage, so an operation can issue in every cycle. Window reads
// issue in the cycle they are accepted and add the matching events still in the queue, so a
// read sees exactly the events taken before it. A clear marks its words as zero at once and a
// background pass then writes them, the reset pass over every word included.
module kl_hist
  import kl_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter type event_t = kl_hist_event_t,
    parameter type ctrl_t = kl_hist_ctrl_t,
    parameter type rd_req_t = kl_hist_rd_req_t,
    parameter type rd_rsp_t = kl_hist_rd_rsp_t
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  ctrl_t                   ctrl,
    input  event_t                  hist_event,
    input  logic                    hist_event_valid,
    output logic                    hist_event_ready,
    input  logic                    clear_valid,
    input  logic    [Cfg.codes-1:0] clear_mask,
    input  rd_req_t                 rd_req,
    input  logic                    rd_req_valid,
    output logic                    rd_req_ready,
    output rd_rsp_t                 rd_rsp,
    output logic                    rd_rsp_valid,
    output logic                    busy
);

  localparam int unsigned Codes = Cfg.codes;
  localparam int unsigned CountBits = Cfg.hist_count_bits;
  localparam int unsigned Pairs = HIST_BINS / 2;
  localparam int unsigned PairBits = $clog2(Pairs);
  localparam int unsigned Words = Codes * Pairs;
  localparam int unsigned WordBits = $clog2(Words);
  localparam int unsigned CodeBits = WordBits - PairBits;
  localparam int unsigned WordWidth = 2 * CountBits;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueBits = $clog2(QueueDepth);
  localparam int unsigned FillBits = $clog2(QueueDepth + 1);
  localparam int unsigned StepBits = $clog2(QueueDepth + 1);

  if (Codes < 2 || CountBits < 1 || CountBits > 32) begin : g_cfg_check
    $error("kl_hist needs at least 2 codes and counters of 1 to 32 bits");
  end

  typedef logic [CodeBits-1:0] code_t;
  typedef logic [HIST_BIN_BITS-1:0] bin_t;
  typedef logic [WordBits-1:0] word_t;
  typedef logic [CountBits-1:0] count_t;

  typedef struct packed {
    code_t code;
    bin_t  bin;
  } counter_t;

  function automatic word_t word_of(input counter_t counter);
    return word_t'({counter.code, counter.bin[HIST_BIN_BITS-1:1]});
  endfunction

  // incoming event
  counter_t event_counter;
  logic event_kind_ok;
  logic event_counted;

  assign event_counter.code = code_t'(hist_event.code);
  assign event_counter.bin  = hist_event.fail ? bin_t'(HIST_FAIL_BIN) : bin_t'(hist_event.iters);

  always_comb begin
    case (ctrl.filter)
      2'(KL_HIST_FIRST): event_kind_ok = !hist_event.added;
      2'(KL_HIST_ADDED): event_kind_ok = hist_event.added;
      default: event_kind_ok = 1'b1;
    endcase
  end

  // bin 0 counts nothing, so an event that would land there is dropped with the filtered ones
  assign event_counted = ctrl.enable && event_kind_ok && event_counter.bin != bin_t'(HIST_RESERVED_BIN);

  // window read
  counter_t read_counter;
  word_t read_word;
  logic read_issue;
  logic read_writes;
  logic read_in_data_q;

  assign read_counter.code = code_t'(rd_req.code);
  assign read_counter.bin = rd_req.bin;
  assign read_word = word_of(read_counter);
  assign rd_req_ready = !read_in_data_q;
  assign read_issue = rd_req_valid && rd_req_ready;
  assign read_writes = rd_req.clear && read_counter.bin != bin_t'(HIST_RESERVED_BIN);

  // event queue
  counter_t queue_q[QueueDepth];
  logic [QueueDepth-1:0] queue_valid_q;
  logic [QueueDepth-1:0] queue_killed_q;
  logic [QueueBits-1:0] head_q;
  logic [QueueBits-1:0] tail_q;
  logic [FillBits-1:0] fill_q;
  logic [FillBits-1:0] fill_next;
  logic event_ready_q;
  logic push;
  logic pop;
  logic [QueueDepth-1:0] kill_now;
  logic [QueueDepth-1:0] read_match;
  logic [StepBits-1:0] read_queued;
  counter_t head;
  logic head_live;
  logic event_issue;

  assign hist_event_ready = event_ready_q;
  assign push = hist_event_valid && event_ready_q && event_counted;
  assign head = queue_q[head_q];

  always_comb begin
    read_queued = '0;
    for (int entry = 0; entry < QueueDepth; entry++) begin
      read_match[entry] = queue_valid_q[entry] && !queue_killed_q[entry]
          && queue_q[entry] == read_counter;
      kill_now[entry] = (clear_valid && clear_mask[queue_q[entry].code])
          || (read_issue && read_writes && read_match[entry]);
      read_queued = read_queued + StepBits'(read_match[entry]);
    end
  end

  assign head_live = queue_valid_q[head_q] && !queue_killed_q[head_q] && !kill_now[head_q];
  assign pop = queue_valid_q[head_q] && (queue_killed_q[head_q] || event_issue);
  assign fill_next = fill_q + FillBits'(push) - FillBits'(pop);

  always_ff @(posedge clk) begin
    if (push) begin
      queue_q[tail_q] <= event_counter;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q <= '0;
      queue_killed_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      fill_q <= '0;
      event_ready_q <= 1'b1;
    end else begin
      queue_killed_q <= queue_killed_q | (kill_now & queue_valid_q);
      if (pop) begin
        queue_valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
      if (push) begin
        queue_valid_q[tail_q] <= 1'b1;
        queue_killed_q[tail_q] <= 1'b0;
        tail_q <= tail_q + 1'b1;
      end
      fill_q <= fill_next;
      event_ready_q <= fill_next < FillBits'(QueueDepth);
    end
  end

  // zero pending marks and the clear pass
  logic [Codes-1:0][Pairs-1:0] zero_q;
  logic [Codes-1:0] code_pending;
  code_t pass_code;
  logic [PairBits-1:0] pass_pair;
  word_t pass_word;
  logic pass_issue;

  always_comb begin
    pass_code = '0;
    pass_pair = '0;
    for (int code = Codes - 1; code >= 0; code--) begin
      code_pending[code] = |zero_q[code];
      if (code_pending[code]) begin
        pass_code = code_t'(code);
      end
    end
    for (int pair = Pairs - 1; pair >= 0; pair--) begin
      if (zero_q[pass_code][pair]) begin
        pass_pair = PairBits'(pair);
      end
    end
  end

  assign pass_word = word_t'({pass_code, pass_pair});
  assign busy = |code_pending;

  // issue: window read, then a word of the clear pass, then the queue head
  word_t issue_word;
  logic issue_valid;
  logic issue_writes;
  logic issue_zero;
  logic [StepBits-1:0] issue_step;

  assign pass_issue = !read_issue && busy;
  assign event_issue = !read_issue && !busy && head_live;
  assign issue_valid = read_issue || pass_issue || event_issue;
  assign issue_writes = pass_issue || event_issue || (read_issue && read_writes);
  assign issue_word = read_issue ? read_word : pass_issue ? pass_word : word_of(head);
  assign issue_zero = pass_issue || zero_q[issue_word[WordBits-1:PairBits]][issue_word[PairBits-1:0]];
  assign issue_step = read_issue ? read_queued : StepBits'(event_issue);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_q <= '1;
    end else begin
      if (issue_valid && issue_writes) begin
        zero_q[issue_word[WordBits-1:PairBits]][issue_word[PairBits-1:0]] <= 1'b0;
      end
      if (clear_valid) begin
        for (int code = 0; code < Codes; code++) begin
          if (clear_mask[code]) begin
            zero_q[code] <= '1;
          end
        end
      end
    end
  end

  // data stage
  logic data_valid_q;
  logic data_writes_q;
  word_t data_word_q;
  logic data_high_q;
  logic data_zero_q;
  logic data_from_write_q;
  logic data_from_written_q;
  logic data_clear_q;
  logic data_reserved_q;
  logic [StepBits-1:0] data_step_q;
  logic [WordWidth-1:0] ram_word;
  logic [WordWidth-1:0] old_word;
  logic [WordWidth-1:0] new_word;
  count_t old_count;
  count_t new_count;
  count_t kept_count;
  logic carry;
  count_t sum;

  // write stage and the word written one cycle before
  logic write_valid_q;
  word_t write_word_q;
  logic [WordWidth-1:0] write_data_q;
  logic [WordWidth-1:0] written_data_q;

  kl_ram_1r1w #(
      .Cfg  (Cfg),
      .Words(Words),
      .Width(WordWidth)
  ) u_ram (
      .clk    (clk),
      .rd_en  ((read_issue || event_issue) && !issue_zero),
      .rd_addr(issue_word),
      .rd_data(ram_word),
      .wr_en  (write_valid_q),
      .wr_addr(write_word_q),
      .wr_data(write_data_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_q   <= 1'b0;
      data_writes_q  <= 1'b0;
      read_in_data_q <= 1'b0;
    end else begin
      data_valid_q   <= issue_valid;
      data_writes_q  <= issue_valid && issue_writes;
      read_in_data_q <= read_issue;
    end
  end

  // The forward selects are decided at issue against the words one and two stages ahead,
  // because the RAM returns the old word for a read in the cycle of its write.
  always_ff @(posedge clk) begin
    if (issue_valid) begin
      data_word_q <= issue_word;
      data_high_q <= read_issue ? read_counter.bin[0] : head.bin[0];
      data_zero_q <= issue_zero;
      data_from_write_q <= data_writes_q && data_word_q == issue_word;
      data_from_written_q <= write_valid_q && write_word_q == issue_word;
      data_clear_q <= read_issue && read_writes;
      data_reserved_q <= read_issue && read_counter.bin == bin_t'(HIST_RESERVED_BIN);
      data_step_q <= issue_step;
    end
  end

  always_comb begin
    if (data_zero_q) begin
      old_word = '0;
    end else if (data_from_write_q) begin
      old_word = write_data_q;
    end else if (data_from_written_q) begin
      old_word = written_data_q;
    end else begin
      old_word = ram_word;
    end
    old_count = data_high_q ? old_word[WordWidth-1:CountBits] : old_word[CountBits-1:0];
    {carry, sum} = {1'b0, old_count} + (CountBits + 1)'(data_step_q);
    new_count = carry ? '1 : sum;
    kept_count = data_clear_q ? '0 : new_count;
    new_word = data_high_q ? {kept_count, old_word[CountBits-1:0]}
        : {old_word[WordWidth-1:CountBits], kept_count};
  end

  // write stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= data_valid_q && data_writes_q;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid_q && data_writes_q) begin
      write_word_q <= data_word_q;
      write_data_q <= new_word;
    end
    if (write_valid_q) begin
      written_data_q <= write_data_q;
    end
  end

  // read response
  logic   rsp_valid_q;
  count_t rsp_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= read_in_data_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_in_data_q) begin
      rsp_count_q <= data_reserved_q ? '0 : new_count;
    end
  end

  always_comb begin
    rd_rsp = '0;
    rd_rsp.count = 32'(rsp_count_q);
  end

  assign rd_rsp_valid = rsp_valid_q;

`ifndef SYNTHESIS
  // reads accepted and not yet answered
  logic [1:0] reads_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open_q <= '0;
    end else begin
      reads_open_q <= reads_open_q + 2'(read_issue) - 2'(rd_rsp_valid);
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n) hist_event_valid |-> hist_event_ready)
  else $error("kl_hist: event presented while the queue is full");

  assert property (@(posedge clk) disable iff (!rst_n)
      hist_event_valid |-> 32'(hist_event.code) < Codes)
  else $error("kl_hist: event for code %0d", hist_event.code);

  assert property (@(posedge clk) disable iff (!rst_n)
      hist_event_valid && !hist_event.fail |-> 32'(hist_event.iters) < HIST_FAIL_BIN)
  else $error("kl_hist: decode OK after %0d iterations", hist_event.iters);

  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid |-> 32'(rd_req.code) < Codes)
  else $error("kl_hist: window read of code %0d", rd_req.code);

  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid |-> reads_open_q == '0 || rd_rsp_valid)
  else $error("kl_hist: second window read before the first was answered");

  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid |-> reads_open_q == 2'd1)
  else $error("kl_hist: response without a read");

  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> ##2 rd_rsp_valid)
  else $error("kl_hist: window read not answered two cycles after it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n) fill_q <= FillBits'(QueueDepth))
  else $error("kl_hist: event queue holds %0d entries", fill_q);

  assert property (@(posedge clk) disable iff (!rst_n) push |-> fill_q < FillBits'(QueueDepth))
  else $error("kl_hist: event queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) $countones(queue_valid_q) == 32'(fill_q))
  else $error("kl_hist: queue valid bits disagree with the fill count");

  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid && data_reserved_q |-> rd_rsp.count == '0)
  else $error("kl_hist: bin 0 read as %0d", rd_rsp.count);

  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid_q && write_word_q[PairBits-1:0] == '0 |-> write_data_q[CountBits-1:0] == '0)
  else
    $error("kl_hist: bin 0 of word %0d written as %0d", write_word_q, write_data_q[CountBits-1:0]);

  assert property (@(posedge clk) disable iff (!rst_n) data_valid_q && !data_clear_q |-> new_count >= old_count)
  else $error("kl_hist: counter went from %0d to %0d", old_count, new_count);

  assert property (@(posedge clk) disable iff (!rst_n) data_valid_q && data_step_q != '0 && !carry
      |-> new_count == old_count + count_t'(data_step_q))
  else $error("kl_hist: counter below saturation added wrongly");

  assert property (@(posedge clk) disable iff (!rst_n)
      queue_valid_q[head_q] && !queue_killed_q[head_q] && !kill_now[head_q] && !busy && !read_issue |->
      event_issue)
  else $error("kl_hist: queued event waited with the pipeline free");

  assert property (@(posedge clk) disable iff (!rst_n) busy && !read_issue |-> pass_issue)
  else $error("kl_hist: clear pass waited with the pipeline free");

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
