// Invariants of the histogram unit, proved together with its read checks
module kl_hist_lemmas
  import kl_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG
) (
    input logic clk,
    input logic rst_n
);

  localparam int unsigned Codes = Cfg.codes;
  localparam int unsigned CountBits = Cfg.hist_count_bits;
  localparam int unsigned Pairs = HIST_BINS / 2;
  localparam int unsigned PairBits = $clog2(Pairs);
  localparam int unsigned Words = Codes * Pairs;
  localparam int unsigned WordBits = $clog2(Words);
  localparam int unsigned CodeBits = WordBits - PairBits;
  localparam int unsigned CounterBits = CodeBits + HIST_BIN_BITS;
  localparam int unsigned WordWidth = 2 * CountBits;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueBits = 2;
  localparam int unsigned FillBits = 3;
  localparam int unsigned TallyBits = CountBits + 2;
  localparam int unsigned StepBits = 3;
`ifdef FORMAL
  localparam int unsigned Watches = 1;
`else
  localparam int unsigned Watches = Codes * HIST_BINS;
`endif

  typedef logic [CountBits-1:0] count_t;
  typedef logic [CounterBits-1:0] counter_t;
  typedef logic [WordBits-1:0] word_t;
  typedef logic [TallyBits-1:0] tally_t;

  function automatic count_t half(input logic [WordWidth-1:0] word, input logic high);
    return high ? word[WordWidth-1:CountBits] : word[CountBits-1:0];
  endfunction

  function automatic count_t saturated(input count_t value, input logic [StepBits-1:0] step);
    logic [CountBits+StepBits-1:0] total;
    total = (CountBits + StepBits)'(value) + (CountBits + StepBits)'(step);
    return total > (CountBits + StepBits)'(count_t'('1)) ? '1 : count_t'(total);
  endfunction

  // state of the unit and of its property module
  logic [Codes-1:0][Pairs-1:0] zero;
  logic fetch_writes;
  logic fetch_read;
  word_t fetch_word;
  logic fetch_reserved;
  logic [1:0] fetch_clear;
  logic [1:0][StepBits-1:0] fetch_step;
  logic [3:0] fetch_source;
  logic data_writes;
  logic data_read;
  word_t data_word;
  logic data_reserved;
  logic [WordWidth-1:0] new_word;
  logic [1:0][CountBits-1:0] sum;
  logic write_valid;
  word_t write_word;
  logic [WordWidth-1:0] write_data;
  logic [WordWidth-1:0] ram[Words];
  counter_t queue[QueueDepth];
  logic [QueueDepth-1:0] queue_valid;
  logic [QueueDepth-1:0] queue_killed;
  logic [QueueBits-1:0] head;
  logic [QueueBits-1:0] tail;
  logic [FillBits-1:0] fill;
  logic event_ready;
  logic rsp_valid;
  count_t rsp_count;
  logic read_open;
  logic [2:0] read_age;

  assign zero = kl_hist.zero_q;
  assign fetch_writes = kl_hist.fetch_writes_q;
  assign fetch_read = kl_hist.fetch_read_q;
  assign fetch_word = kl_hist.fetch_word_q;
  assign fetch_reserved = kl_hist.fetch_reserved_q;
  assign fetch_clear = kl_hist.fetch_clear_q;
  assign fetch_step = kl_hist.fetch_step_q;
  assign fetch_source = kl_hist.fetch_source_q;
  assign data_writes = kl_hist.data_writes_q;
  assign data_read = kl_hist.data_read_q;
  assign data_word = kl_hist.data_word_q;
  assign data_reserved = kl_hist.data_reserved_q;
  assign new_word = kl_hist.new_word;
  assign sum = kl_hist.sum;
  assign write_valid = kl_hist.write_valid_q;
  assign write_word = kl_hist.write_word_q;
  assign write_data = kl_hist.write_data_q;
  assign queue_valid = kl_hist.queue_valid_q;
  assign queue_killed = kl_hist.queue_killed_q;
  assign head = kl_hist.head_q;
  assign tail = kl_hist.tail_q;
  assign fill = kl_hist.fill_q;
  assign event_ready = kl_hist.event_ready_q;
  assign rsp_valid = kl_hist.rsp_valid_q;
  assign rsp_count = kl_hist.rsp_count_q;
  assign read_open = kl_hist.u_props.read_open_q;
  assign read_age = kl_hist.u_props.read_age_q;

  for (genvar word = 0; word < Words; word++) begin : g_ram
    assign ram[word] = kl_hist.u_ram.g_flop.mem[word];
  end

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_queue
    assign queue[entry] = kl_hist.queue_q[entry];
  end

  // the queue holds fill entries from the head on
  logic queue_ok;

  always_comb begin
    logic [FillBits-1:0] count;
    count = '0;
    queue_ok = tail == head + QueueBits'(fill) && event_ready == (fill < FillBits'(QueueDepth))
        && fill <= FillBits'(QueueDepth);
    for (int entry = 0; entry < QueueDepth; entry++) begin
      logic [QueueBits-1:0] offset;
      offset = QueueBits'(entry) - head;
      count  = count + FillBits'(queue_valid[entry]);
      if (queue_valid[entry] != ({1'b0, offset} < fill)) begin
        queue_ok = 1'b0;
      end
    end
    if (count != fill) begin
      queue_ok = 1'b0;
    end
  end

  // the one open read is in the fetch or data stage or in the response register
  logic read_ok;

  assign read_ok = fetch_read == read_age[0] && data_read == read_age[1] && rsp_valid == read_age[2]
      && read_open == |read_age && (read_age & (read_age - 1'b1)) == '0;

  // Each watched counter is the value that a read issued now would find in the marks, the
  // pipeline and the RAM, plus the events of the counter still queued, saturated. An operation
  // in the fetch stage has no result yet, so its result is worked out from what it will start
  // from: zero if it selected no source, else the word as the later stages and the RAM hold it.
  logic [Watches-1:0] counter_ok;
  logic [Watches-1:0] answer_ok;
  logic [Watches-1:0] tally_ok;

  for (genvar index = 0; index < Watches; index++) begin : g_watch
    counter_t watch;
    word_t word;
    logic high;
    count_t reference;
    tally_t events;
    tally_t returned;
    logic exact;
    logic open;
    logic open_clear;
    count_t expect_count;
    tally_t expect_events;
    tally_t expect_returned;
    logic expect_exact;
    count_t settled;
    count_t fetch_start;
    count_t fetch_result;
    count_t base;
    logic [CountBits:0] total;
    count_t expected;

    assign watch = kl_hist.u_props.g_watch[index].watch;
    assign reference = kl_hist.u_props.g_watch[index].reference_q;
    assign events = kl_hist.u_props.g_watch[index].events_q;
    assign returned = kl_hist.u_props.g_watch[index].returned_q;
    assign exact = kl_hist.u_props.g_watch[index].exact_q;
    assign open = kl_hist.u_props.g_watch[index].open_q;
    assign open_clear = kl_hist.u_props.g_watch[index].open_clear_q;
    assign expect_count = kl_hist.u_props.g_watch[index].expect_q;
    assign expect_events = kl_hist.u_props.g_watch[index].expect_events_q;
    assign expect_returned = kl_hist.u_props.g_watch[index].expect_returned_q;
    assign expect_exact = kl_hist.u_props.g_watch[index].expect_exact_q;
    assign word = word_t'(watch >> 1);
    assign high = watch[0];

    always_comb begin
      if (data_writes && data_word == word) begin
        settled = half(new_word, high);
      end else if (write_valid && write_word == word) begin
        settled = half(write_data, high);
      end else begin
        settled = half(ram[word], high);
      end
      fetch_start  = fetch_source == '0 ? '0 : settled;
      fetch_result = fetch_clear[high] ? '0 : saturated(fetch_start, fetch_step[high]);
      if (zero[word[WordBits-1:PairBits]][word[PairBits-1:0]]) begin
        base = '0;
      end else if (fetch_writes && fetch_word == word) begin
        base = fetch_result;
      end else begin
        base = settled;
      end
      total = (CountBits + 1)'(base);
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (queue_valid[entry] && !queue_killed[entry] && queue[entry] == watch) begin
          total = total + 1'b1;
        end
      end
      expected = total > (CountBits + 1)'(count_t'('1)) ? '1 : count_t'(total);
    end

    assign counter_ok[index] = reference == expected
        && (watch[HIST_BIN_BITS-1:0] != '0 || reference == '0);
    assign answer_ok[index] = !open || (read_open
        && (!read_age[0] || (fetch_reserved ? '0 : saturated(
        fetch_start, fetch_step[high]
    )) == expect_count) && (!read_age[1] || (data_reserved ? '0 : sum[high]) == expect_count) &&
        (!read_age[2] || rsp_count == expect_count));
    assign tally_ok[index] = (!exact
        || events == returned + tally_t'(reference) + (open && open_clear ? tally_t'(expect_count) : '0))
        && (!open || !expect_exact || expect_events == expect_returned + tally_t'(expect_count));
  end

`ifdef FORMAL
  hs_queue :
  assert property (@(posedge clk) disable iff (!rst_n) queue_ok);
  hs_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_ok);
  hs_counter :
  assert property (@(posedge clk) disable iff (!rst_n) &counter_ok);
  hs_answer_held :
  assert property (@(posedge clk) disable iff (!rst_n) &answer_ok);
  hs_tally :
  assert property (@(posedge clk) disable iff (!rst_n) &tally_ok);
`else
  /* verilator lint_off SYNCASYNCNET */
  hs_queue :
  assert property (@(posedge clk) disable iff (!rst_n) queue_ok)
  else $error("kl_hist_lemmas: event queue pointers, fill and valid bits disagree");

  hs_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_ok)
  else $error("kl_hist_lemmas: open read out of step with the pipeline");

  hs_counter :
  assert property (@(posedge clk) disable iff (!rst_n) &counter_ok)
  else $error("kl_hist_lemmas: a counter differs from its reference");

  hs_answer_held :
  assert property (@(posedge clk) disable iff (!rst_n) &answer_ok)
  else $error("kl_hist_lemmas: open read carries another count than its reference");

  hs_tally :
  assert property (@(posedge clk) disable iff (!rst_n) &tally_ok)
  else $error("kl_hist_lemmas: events and returned counts disagree");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

bind kl_hist kl_hist_lemmas #(
    .Cfg(Cfg)
) u_lemmas (
    .clk  (clk),
    .rst_n(rst_n)
);
