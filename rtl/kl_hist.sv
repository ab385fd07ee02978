// Decode outcome histograms. The counters sit two to a RAM word and every change is a
// read-modify-write through one four-stage pipeline (issue, fetch, data, write). The fetch stage
// only registers the RAM word, and every write still in flight is forwarded into the data stage,
// so an operation can issue in every cycle. Window reads issue in the cycle they are accepted
// and add the matching events still in the queue, so a read sees exactly the events taken before
// it. A clear marks its words as zero at once and a background pass then writes them, the reset
// pass over every word included.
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

  // sources of the data stage's old word
  localparam int unsigned SourceWrite = 0;
  localparam int unsigned SourceWritten = 1;
  localparam int unsigned SourceEarlier = 2;
  localparam int unsigned SourceRam = 3;
  localparam int unsigned SourceCount = 4;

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

  function automatic count_t half_of(input logic [WordWidth-1:0] word, input int half);
    return word[half*CountBits+:CountBits];
  endfunction

  // Saturating add of a step of at most QueueDepth. Past the step's bits the carry only runs
  // through ones, so those bits take it from a log-depth prefix AND of the count. A plain adder
  // came out as one long carry chain in synthesis.
  localparam int unsigned LowBits = CountBits > StepBits ? StepBits : CountBits;
  localparam int unsigned HighBits = CountBits - LowBits;
  localparam int unsigned HighWidth = HighBits > 0 ? HighBits : 1;
  localparam int unsigned WideBits = CountBits + StepBits;

  function automatic logic [CountBits:0] add_step(input count_t value,
                                                  input logic [StepBits-1:0] step);
    logic [CountBits:0] result;
    logic [WideBits-1:0] wide;
    logic [LowBits:0] low;
    logic [HighWidth:0] ones;
    logic overflow;
    if (HighBits == 0) begin
      wide = WideBits'(value) + WideBits'(step);
      result = (CountBits + 1)'(wide);
      overflow = (wide >> CountBits) != '0;
    end else begin
      low  = (LowBits + 1)'(LowBits'(value)) + (LowBits + 1)'(step);
      ones = {HighWidth'(value >> LowBits), 1'b1};
      for (int span = 1; span <= HighBits; span = span * 2) begin
        for (int bit_index = HighBits; bit_index >= span; bit_index--) begin
          ones[bit_index] = ones[bit_index] & ones[bit_index-span];
        end
      end
      result = (CountBits + 1)'(low[LowBits-1:0]);
      for (int bit_index = 0; bit_index < int'(HighBits); bit_index++) begin
        result[LowBits+bit_index] = value[LowBits+bit_index] ^ (low[LowBits] & ones[bit_index]);
      end
      overflow = low[LowBits] & ones[HighBits];
    end
    result[CountBits] = overflow;
    if (overflow) begin
      result[CountBits-1:0] = '1;
    end
    return result;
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
  logic fetch_read_q;

  assign read_counter.code = code_t'(rd_req.code);
  assign read_counter.bin = rd_req.bin;
  assign read_word = word_of(read_counter);
  assign rd_req_ready = !fetch_read_q;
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
  word_t lookup_word;
  word_t head_word;
  logic read_zero;
  logic head_zero;
  logic ram_read;
  logic issue_high;
  logic issue_clears;
  logic [StepBits-1:0] issue_step;
  logic hit_fetch;
  logic hit_data;
  logic hit_write;

  assign pass_issue = !read_issue && busy;
  assign event_issue = !read_issue && !busy && head_live;
  assign issue_valid = read_issue || pass_issue || event_issue;
  assign issue_writes = pass_issue || event_issue || (read_issue && read_writes);
  assign issue_word = read_issue ? read_word : pass_issue ? pass_word : word_of(head);

  // A read or an event reads the RAM at the word it names. The pass word comes out of the search
  // over the marks late in the cycle, so it is kept off the RAM address and the compares. The
  // mark and forward lookups run for the read and the queue head alike, and read_issue only
  // picks one at the end.
  assign head_word = word_of(head);
  assign lookup_word = read_issue ? read_word : head_word;
  assign read_zero = zero_q[read_word[WordBits-1:PairBits]][read_word[PairBits-1:0]];
  assign head_zero = zero_q[head_word[WordBits-1:PairBits]][head_word[PairBits-1:0]];
  assign issue_zero = read_issue ? read_zero : pass_issue || head_zero;
  assign ram_read = read_issue ? !read_zero : event_issue && !head_zero;
  assign issue_high = read_issue ? read_counter.bin[0] : head.bin[0];
  assign issue_clears = read_issue && read_writes;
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

  // fetch stage: the RAM word is only registered
  logic fetch_valid_q;
  logic fetch_writes_q;
  logic fetch_reads_ram_q;
  word_t fetch_word_q;
  logic fetch_high_q;
  logic fetch_reserved_q;
  logic [1:0] fetch_clear_q;
  logic [1:0][StepBits-1:0] fetch_step_q;
  logic [SourceCount-1:0] fetch_source_q;
  logic [WordWidth-1:0] ram_word;

  // data stage
  logic data_valid_q;
  logic data_writes_q;
  logic data_read_q;
  word_t data_word_q;
  logic data_high_q;
  logic data_reserved_q;
  logic [1:0] data_clear_q;
  logic [1:0][StepBits-1:0] data_step_q;
  logic [1:0][SourceCount-1:0] data_source_q;
  logic [WordWidth-1:0] ram_q;
  logic [WordWidth-1:0] new_word;
  logic [1:0][CountBits-1:0] old_count;
  logic [1:0][CountBits-1:0] sum;
  logic [1:0] carry;

  // write stage and the words written one and two cycles before
  logic write_valid_q;
  word_t write_word_q;
  logic [WordWidth-1:0] write_data_q;
  logic [WordWidth-1:0] written_data_q;
  logic [WordWidth-1:0] earlier_data_q;

  // The RAM returns the old word for a read in the cycle of its write, so every write still
  // in flight when an operation issues is forwarded to it, the latest one winning. The
  // operations one, two and three ahead are then in the write stage and in the two copies of
  // the words written since.
  assign hit_fetch = fetch_writes_q
      && (read_issue ? fetch_word_q == read_word : fetch_word_q == head_word);
  assign hit_data = data_writes_q
      && (read_issue ? data_word_q == read_word : data_word_q == head_word);
  assign hit_write = write_valid_q
      && (read_issue ? write_word_q == read_word : write_word_q == head_word);

  kl_ram_1r1w #(
      .Cfg  (Cfg),
      .Words(Words),
      .Width(WordWidth)
  ) u_ram (
      .clk    (clk),
      .rd_en  (ram_read),
      .rd_addr(lookup_word),
      .rd_data(ram_word),
      .wr_en  (write_valid_q),
      .wr_addr(write_word_q),
      .wr_data(write_data_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
      fetch_writes_q <= 1'b0;
      fetch_read_q <= 1'b0;
      fetch_reads_ram_q <= 1'b0;
    end else begin
      fetch_valid_q <= issue_valid;
      fetch_writes_q <= issue_valid && issue_writes;
      fetch_read_q <= read_issue;
      fetch_reads_ram_q <= ram_read;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      fetch_word_q <= issue_word;
      fetch_high_q <= issue_high;
      fetch_reserved_q <= read_issue && read_counter.bin == bin_t'(HIST_RESERVED_BIN);
      fetch_clear_q <= {issue_clears && issue_high, issue_clears && !issue_high};
      fetch_step_q[1] <= issue_high ? issue_step : '0;
      fetch_step_q[0] <= issue_high ? '0 : issue_step;
      fetch_source_q[SourceWrite] <= !issue_zero && hit_fetch;
      fetch_source_q[SourceWritten] <= !issue_zero && !hit_fetch && hit_data;
      fetch_source_q[SourceEarlier] <= !issue_zero && !hit_fetch && !hit_data && hit_write;
      fetch_source_q[SourceRam] <= !issue_zero && !hit_fetch && !hit_data && !hit_write;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_reads_ram_q) begin
      ram_q <= ram_word;
    end
  end

  // data stage: merge, then both halves added in parallel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_q  <= 1'b0;
      data_writes_q <= 1'b0;
      data_read_q   <= 1'b0;
    end else begin
      data_valid_q  <= fetch_valid_q;
      data_writes_q <= fetch_valid_q && fetch_writes_q;
      data_read_q   <= fetch_valid_q && fetch_read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_valid_q) begin
      data_word_q <= fetch_word_q;
      data_high_q <= fetch_high_q;
      data_reserved_q <= fetch_reserved_q;
      data_clear_q <= fetch_clear_q;
      data_step_q <= fetch_step_q;
      data_source_q <= {2{fetch_source_q}};
    end
  end

  // An operation that starts from zero has no source selected. Each half has its own copy of
  // the selects to halve their load.
  always_comb begin
    logic [SourceCount-1:0] source;
    for (int half = 0; half < 2; half++) begin
      source = data_source_q[half];
      old_count[half] = ({CountBits{source[SourceWrite]}} & half_of(write_data_q, half)) |
          ({CountBits{source[SourceWritten]}} & half_of(written_data_q, half)) |
          ({CountBits{source[SourceEarlier]}} & half_of(earlier_data_q, half)) |
          ({CountBits{source[SourceRam]}} & half_of(ram_q, half));
      {carry[half], sum[half]} = add_step(old_count[half], data_step_q[half]);
      new_word[half*CountBits+:CountBits] = data_clear_q[half] ? '0 : sum[half];
    end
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
    written_data_q <= write_data_q;
    earlier_data_q <= written_data_q;
  end

  // read response
  logic   rsp_valid_q;
  count_t rsp_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= data_read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (data_read_q) begin
      rsp_count_q <= data_reserved_q ? '0 : sum[data_high_q];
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

  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> ##3 rd_rsp_valid)
  else $error("kl_hist: window read not answered three cycles after it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n) fill_q <= FillBits'(QueueDepth))
  else $error("kl_hist: event queue holds %0d entries", fill_q);

  assert property (@(posedge clk) disable iff (!rst_n) push |-> fill_q < FillBits'(QueueDepth))
  else $error("kl_hist: event queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) $countones(queue_valid_q) == 32'(fill_q))
  else $error("kl_hist: queue valid bits disagree with the fill count");

  assert property (@(posedge clk) disable iff (!rst_n) data_read_q && data_reserved_q |=> rd_rsp.count == '0)
  else $error("kl_hist: bin 0 read as %0d", rd_rsp.count);

  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid_q && write_word_q[PairBits-1:0] == '0 |-> write_data_q[CountBits-1:0] == '0)
  else
    $error("kl_hist: bin 0 of word %0d written as %0d", write_word_q, write_data_q[CountBits-1:0]);

  assert property (@(posedge clk) disable iff (!rst_n) data_valid_q |-> $onehot0(
      data_source_q[0]
  ) && data_source_q[0] == data_source_q[1])
  else $error("kl_hist: data stage takes its word from %b", data_source_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      data_valid_q |-> data_step_q[0] == '0 || data_step_q[1] == '0)
  else $error("kl_hist: both halves of word %0d stepped", data_word_q);

  for (genvar half = 0; half < 2; half++) begin : g_half_check
    assert property (@(posedge clk) disable iff (!rst_n)
        data_valid_q && !data_clear_q[half] |-> sum[half] >= old_count[half])
    else $error("kl_hist: counter went from %0d to %0d", old_count[half], sum[half]);

    assert property (@(posedge clk) disable iff (!rst_n)
        data_valid_q && !carry[half] |-> sum[half] == old_count[half] + count_t'(data_step_q[half]))
    else $error("kl_hist: counter below saturation added wrongly");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      queue_valid_q[head_q] && !queue_killed_q[head_q] && !kill_now[head_q] && !busy && !read_issue |->
      event_issue)
  else $error("kl_hist: queued event waited with the pipeline free");

  assert property (@(posedge clk) disable iff (!rst_n) busy && !read_issue |-> pass_issue)
  else $error("kl_hist: clear pass waited with the pipeline free");

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
