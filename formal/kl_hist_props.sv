// Checks on the histogram unit, bound into every kl_hist
module kl_hist_props
  import kl_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG
) (
    input logic                            clk,
    input logic                            rst_n,
    input kl_hist_ctrl_t                   ctrl,
    input kl_hist_event_t                  hist_event,
    input logic                            hist_event_valid,
    input logic                            hist_event_ready,
    input logic                            clear_valid,
    input logic            [Cfg.codes-1:0] clear_mask,
    input kl_hist_rd_req_t                 rd_req,
    input logic                            rd_req_valid,
    input logic                            rd_req_ready,
    input kl_hist_rd_rsp_t                 rd_rsp,
    input logic                            rd_rsp_valid,
    input logic                            busy
);

  localparam int unsigned Codes = Cfg.codes;
  localparam int unsigned CountBits = Cfg.hist_count_bits;
  localparam int unsigned CodeBits = $clog2(Codes);
  localparam int unsigned CounterBits = CodeBits + HIST_BIN_BITS;
  localparam int unsigned TallyBits = CountBits + 2;
`ifdef FORMAL
  localparam int unsigned Watches = 1;
`else
  localparam int unsigned Watches = Codes * HIST_BINS;
`endif

  typedef logic [CountBits-1:0] count_t;
  typedef logic [CounterBits-1:0] counter_t;
  typedef logic [TallyBits-1:0] tally_t;

  // port events in the order the interface specification gives them: read, clear, event
  logic read_fire;
  logic event_counted;
  counter_t read_counter;
  counter_t event_counter;
  logic [HIST_BIN_BITS-1:0] event_bin;

  assign read_fire = rd_req_valid && rd_req_ready;
  assign read_counter = {CodeBits'(rd_req.code), rd_req.bin};
  assign event_bin = hist_event.fail ? HIST_BIN_BITS'(HIST_FAIL_BIN) : HIST_BIN_BITS'(hist_event.iters);
  assign event_counter = {CodeBits'(hist_event.code), event_bin};
  assign event_counted = hist_event_valid && ctrl.enable && event_bin != HIST_BIN_BITS'(HIST_RESERVED_BIN)
      && (ctrl.filter != 2'd1 || !hist_event.added) && (ctrl.filter != 2'd2 || hist_event.added);

  // the one read kl_regs keeps open, answered three cycles after it was accepted
  logic read_open_q;
  logic [2:0] read_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open_q <= 1'b0;
      read_age_q  <= '0;
    end else begin
      if (rd_rsp_valid) begin
        read_open_q <= 1'b0;
      end
      if (read_fire) begin
        read_open_q <= 1'b1;
      end
      read_age_q <= {read_age_q[1:0], read_fire};
    end
  end

  logic answer_ok;

  assign answer_ok = rd_rsp_valid == read_age_q[2];

  // reference of each watched counter: in the simulator every counter, in the proof one counter
  // chosen freely during reset
  logic [Watches-1:0] count_ok;
  logic [Watches-1:0] once_ok;

  for (genvar index = 0; index < Watches; index++) begin : g_watch
    counter_t watch;
    count_t reference_q;
    tally_t events_q;
    tally_t returned_q;
    logic exact_q;
    logic open_q;
    logic open_clear_q;
    count_t expect_q;
    tally_t expect_events_q;
    tally_t expect_returned_q;
    logic expect_exact_q;
    logic read_hit;
    logic read_clears;
    logic clear_hit;
    logic event_hit;
    count_t after_read;
    count_t after_clear;
    tally_t returned_now;

`ifdef FORMAL
    counter_t watch_seed;
    counter_t watch_q;

    // the proof job turns watch_seed into a free input
    assign watch_seed = '0;
    assign watch = watch_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        watch_q <= watch_seed;
      end
    end
`else
    assign watch = counter_t'(index);
`endif

    assign read_hit = read_fire && read_counter == watch;
    assign read_clears = read_hit && rd_req.clear && watch[HIST_BIN_BITS-1:0] != '0;
    assign clear_hit = clear_valid && clear_mask[watch[CounterBits-1:HIST_BIN_BITS]];
    assign event_hit = event_counted && event_counter == watch;
    assign after_read = read_clears ? '0 : reference_q;
    assign after_clear = clear_hit ? '0 : after_read;

    // a read can be accepted in the cycle the one before it is answered
    assign returned_now = rd_rsp_valid && open_q && open_clear_q ? returned_q + tally_t'(rd_rsp.count)
        : returned_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reference_q <= '0;
        events_q <= '0;
        returned_q <= '0;
        exact_q <= 1'b1;
        open_q <= 1'b0;
        open_clear_q <= 1'b0;
        expect_q <= '0;
        expect_events_q <= '0;
        expect_returned_q <= '0;
        expect_exact_q <= 1'b0;
      end else begin
        reference_q <= after_clear;
        if (event_hit) begin
          reference_q <= after_clear == '1 ? after_clear : after_clear + 1'b1;
          events_q <= events_q + 1'b1;
          if (after_clear == '1) begin
            exact_q <= 1'b0;
          end
        end
        if (clear_hit) begin
          exact_q <= 1'b0;
        end
        returned_q <= returned_now;
        if (rd_rsp_valid) begin
          open_q <= 1'b0;
        end
        if (read_hit) begin
          open_q <= 1'b1;
          open_clear_q <= read_clears;
          expect_q <= reference_q;
          expect_events_q <= events_q;
          expect_returned_q <= returned_now;
          expect_exact_q <= exact_q;
        end
      end
    end

    // the answer is the counter at the read, saturated and never wrapped
    assign count_ok[index] = !rd_rsp_valid || !open_q || rd_rsp.count == 32'(expect_q);

    // Below saturation and without HIST_CLEAR, the events counted so far are the answers of
    // the reads with clear plus the counter.
    assign once_ok[index] = !rd_rsp_valid || !open_q || !expect_exact_q
        || expect_events_q == expect_returned_q + tally_t'(rd_rsp.count);
  end

`ifdef FORMAL
  env_event_ready :
  assume property (@(posedge clk) disable iff (!rst_n) !hist_event_valid || hist_event_ready);
  env_event_code :
  assume property (@(posedge clk) disable iff (!rst_n)
      !hist_event_valid || 32'(hist_event.code) < Codes);
  env_event_iters :
  assume property (@(posedge clk) disable iff (!rst_n)
      !hist_event_valid || hist_event.fail || 32'(hist_event.iters) < HIST_FAIL_BIN);
  env_read_code :
  assume property (@(posedge clk) disable iff (!rst_n) !rd_req_valid || 32'(rd_req.code) < Codes);
  env_read_one :
  assume property (@(posedge clk) disable iff (!rst_n)
      !rd_req_valid || !read_open_q || rd_rsp_valid);

  hs_count :
  assert property (@(posedge clk) disable iff (!rst_n) &count_ok);
  hs_once :
  assert property (@(posedge clk) disable iff (!rst_n) &once_ok);
  hs_answer :
  assert property (@(posedge clk) disable iff (!rst_n) answer_ok);
  hs_read_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_req_valid || rd_req_ready);
`else
  /* verilator lint_off SYNCASYNCNET */
  env_event_ready :
  assume property (@(posedge clk) disable iff (!rst_n) hist_event_valid |-> hist_event_ready)
  else $error("kl_hist_props: event presented while the queue is full");

  env_event_code :
  assume property (@(posedge clk) disable iff (!rst_n)
      hist_event_valid |-> 32'(hist_event.code) < Codes)
  else $error("kl_hist_props: event for code %0d", hist_event.code);

  env_event_iters :
  assume property (@(posedge clk) disable iff (!rst_n)
      hist_event_valid && !hist_event.fail |-> 32'(hist_event.iters) < HIST_FAIL_BIN)
  else $error("kl_hist_props: decode OK after %0d iterations", hist_event.iters);

  env_read_code :
  assume property (@(posedge clk) disable iff (!rst_n) rd_req_valid |-> 32'(rd_req.code) < Codes)
  else $error("kl_hist_props: window read of code %0d", rd_req.code);

  env_read_one :
  assume property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid |-> !read_open_q || rd_rsp_valid)
  else $error("kl_hist_props: second window read while one is open");

  hs_count :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid |-> &count_ok)
  else $error("kl_hist_props: read answered %0d, the reference has another count", rd_rsp.count);

  hs_once :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid |-> &once_ok)
  else $error("kl_hist_props: events counted and returned disagree");

  hs_answer :
  assert property (@(posedge clk) disable iff (!rst_n) answer_ok)
  else $error("kl_hist_props: response not three cycles after its read");

  hs_read_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid |-> rd_req_ready)
  else $error("kl_hist_props: window read held back");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

bind kl_hist kl_hist_props #(.Cfg(Cfg)) u_props (.*);
