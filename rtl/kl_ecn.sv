// Elementary check node. Four bubbles walk fixed paths of the candidate matrix of
// U and V, and in each of the N_OP walk cycles the cheapest bubble (lowest number on
// a tie) gives up its candidate, which joins the output unless its symbol is already
// there. Two more cycles mark the unused symbols and place the fillers, so the result
// is readable 19 cycles after the operands and the next operation can load then.
module kl_ecn
  import kl_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start,
    input  kl_pair_t [MSG_LEN-1:0] u_pair,
    input  kl_pair_t [MSG_LEN-1:0] v_pair,
    input  kl_cost_t               offset,
    output logic                   done,
    output kl_msg_t                result
);

  localparam int unsigned NumOp = Cfg.n_op;
  localparam int unsigned Bubbles = 4;
  localparam int unsigned BubbleBits = $clog2(Bubbles);
  localparam int unsigned IndexBits = BEAT_BITS + 1;
  localparam int unsigned StepBits = $clog2(NumOp);
  localparam int unsigned KeyBits = COST_BITS + 1;

  // Bubbles 0 and 2 walk V against U[0] and U[1], bubbles 1 and 3 walk U against V[0] and V[1]
  localparam logic [Bubbles-1:0] WalksV = 4'b0101;
  localparam int unsigned FixedIndex[Bubbles] = '{0, 0, 1, 1};
  localparam int unsigned FirstIndex[Bubbles] = '{0, 1, 1, 2};

  typedef enum logic [1:0] {
    ECN_IDLE,
    ECN_WALK,
    ECN_MARK,
    ECN_FILL
  } ecn_state_e;

  ecn_state_e state_q;
  logic [StepBits-1:0] step_q;
  logic done_q;
  kl_cost_t offset_q;

  kl_pair_t [MSG_LEN-1:0] u_q;
  kl_pair_t [MSG_LEN-1:0] v_q;
  kl_pair_t [Bubbles-1:0] cur_q;
  kl_pair_t [Bubbles-1:0] next_q;
  logic [Bubbles-1:0] cur_live_q;
  logic [Bubbles-1:0] next_live_q;
  logic [Bubbles-1:0][IndexBits-1:0] ahead_q;

  logic [GF_SIZE-1:0] seen_q;
  kl_found_t count_q;
  kl_cost_t last_cost_q;
  kl_pair_t [MSG_LEN-1:0] list_q;

  logic [MSG_LEN-1:0][FOUND_BITS-1:0] dest_q;
  logic [MSG_LEN-1:0] fill_q;
  kl_cost_t missing_q;
  kl_msg_t result_q;

  kl_pair_t [Bubbles-1:0] ahead_pair;
  logic [Bubbles-1:0] ahead_live;
  logic [Bubbles-1:0][KeyBits-1:0] key;
  logic [Bubbles-1:0] win;
  logic [Bubbles-1:0] cur_seen;
  kl_pair_t taken;
  logic duplicate;
  kl_sym_t [MSG_LEN-1:0] filler;

  if (Cfg.ecn_cycles != NumOp + 3) begin : g_cycles_check
    $error("kl_ecn: an operation is one load, N_OP walk cycles and two fill cycles");
  end

  if (NumOp > MSG_LEN || MSG_LEN < 5) begin : g_length_check
    $error("kl_ecn: the bubble paths need 5 to 16 entries and N_OP at most the list length");
  end

  function automatic kl_pair_t combine(kl_pair_t a, kl_pair_t b);
    logic [COST_BITS:0] sum;
    sum = {1'b0, a.cost} + {1'b0, b.cost};
    combine.sym = a.sym ^ b.sym;
    combine.cost = sum[COST_BITS] ? kl_cost_t'(COST_MAX) : sum[COST_BITS-1:0];
  endfunction

  function automatic kl_pair_t path_pair(logic [BubbleBits-1:0] bubble, int unsigned index,
                                         kl_pair_t [MSG_LEN-1:0] u, kl_pair_t [MSG_LEN-1:0] v);
    if (WalksV[bubble]) return combine(u[FixedIndex[bubble]], v[index]);
    return combine(u[index], v[FixedIndex[bubble]]);
  endfunction

  // Candidate after next of every bubble, one lookup and one add from registers
  always_comb begin
    for (int bubble = 0; bubble < Bubbles; bubble++) begin
      ahead_live[bubble] = !ahead_q[bubble][IndexBits-1];
      if (WalksV[bubble]) begin
        ahead_pair[bubble] = combine(u_q[FixedIndex[bubble]], v_q[ahead_q[bubble][BEAT_BITS-1:0]]);
      end else begin
        ahead_pair[bubble] = combine(u_q[ahead_q[bubble][BEAT_BITS-1:0]], v_q[FixedIndex[bubble]]);
      end
    end
  end

  // Race: all pairwise compares at once, ties to the lower bubble
  always_comb begin
    for (int bubble = 0; bubble < Bubbles; bubble++) begin
      key[bubble] = {!cur_live_q[bubble], cur_q[bubble].cost};
      cur_seen[bubble] = seen_q[cur_q[bubble].sym];
    end
    for (int bubble = 0; bubble < Bubbles; bubble++) begin
      win[bubble] = 1'b1;
      for (int other = 0; other < Bubbles; other++) begin
        if (other < bubble && key[other] <= key[bubble]) win[bubble] = 1'b0;
        if (other > bubble && key[other] < key[bubble]) win[bubble] = 1'b0;
      end
    end
    taken = '0;
    for (int bubble = 0; bubble < Bubbles; bubble++) begin
      taken = taken | (win[bubble] ? cur_q[bubble] : '0);
    end
    duplicate = |(win & cur_seen);
  end

  // Unused symbol s becomes a filler at slot count + (unused symbols below s). The
  // slot is kept up to date during the walk, as every new symbol at or above s moves it
  // one place on, so no prefix count is left for the fill cycles.
  always_comb begin
    for (int slot = 0; slot < MSG_LEN; slot++) begin
      filler[slot] = '0;
      for (int symbol = 0; symbol < MSG_LEN; symbol++) begin
        if (fill_q[symbol] && dest_q[symbol][BEAT_BITS-1:0] == BEAT_BITS'(slot)) begin
          filler[slot] = filler[slot] | kl_sym_t'(symbol);
        end
      end
    end
  end

  // control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ECN_IDLE;
      step_q  <= '0;
      done_q  <= 1'b0;
    end else begin
      done_q <= state_q == ECN_FILL;
      if (start) begin
        state_q <= ECN_WALK;
        step_q  <= '0;
      end else begin
        case (state_q)
          ECN_WALK: begin
            step_q <= step_q + 1'b1;
            if (step_q == StepBits'(NumOp - 1)) state_q <= ECN_MARK;
          end
          ECN_MARK: state_q <= ECN_FILL;
          ECN_FILL: state_q <= ECN_IDLE;
          default:  state_q <= ECN_IDLE;
        endcase
      end
    end
  end

  // operands and bubbles
  always_ff @(posedge clk) begin
    if (start) begin
      u_q      <= u_pair;
      v_q      <= v_pair;
      offset_q <= offset;
      for (int bubble = 0; bubble < Bubbles; bubble++) begin
        cur_q[bubble]   <= path_pair(BubbleBits'(bubble), FirstIndex[bubble], u_pair, v_pair);
        next_q[bubble]  <= path_pair(BubbleBits'(bubble), FirstIndex[bubble] + 1, u_pair, v_pair);
        ahead_q[bubble] <= IndexBits'(FirstIndex[bubble] + 2);
      end
      cur_live_q  <= '1;
      next_live_q <= '1;
    end else if (state_q == ECN_WALK) begin
      for (int bubble = 0; bubble < Bubbles; bubble++) begin
        if (win[bubble]) begin
          cur_q[bubble] <= next_q[bubble];
          cur_live_q[bubble] <= next_live_q[bubble];
          next_q[bubble] <= ahead_pair[bubble];
          next_live_q[bubble] <= ahead_live[bubble];
          if (ahead_live[bubble]) ahead_q[bubble] <= ahead_q[bubble] + 1'b1;
        end
      end
    end
  end

  // output list
  always_ff @(posedge clk) begin
    if (start) begin
      seen_q  <= '0;
      count_q <= '0;
      for (int symbol = 0; symbol < MSG_LEN; symbol++) begin
        dest_q[symbol] <= FOUND_BITS'(symbol);
      end
    end else if (state_q == ECN_WALK) begin
      seen_q <= seen_q | (GF_SIZE'(1) << taken.sym);
      if (!duplicate) begin
        list_q[count_q[BEAT_BITS-1:0]] <= taken;
        count_q <= count_q + 1'b1;
        for (int symbol = 0; symbol < MSG_LEN; symbol++) begin
          if (taken.sym >= kl_sym_t'(symbol)) dest_q[symbol] <= dest_q[symbol] + 1'b1;
        end
        last_cost_q <= taken.cost;
      end
    end
  end

  // fillers
  always_ff @(posedge clk) begin
    logic [COST_BITS:0] sum;
    if (state_q == ECN_MARK) begin
      for (int symbol = 0; symbol < MSG_LEN; symbol++) begin
        fill_q[symbol] <= !seen_q[symbol] && dest_q[symbol] < FOUND_BITS'(MSG_LEN);
      end
      sum = {1'b0, last_cost_q} + {1'b0, offset_q};
      missing_q <= sum[COST_BITS] ? kl_cost_t'(COST_MAX) : sum[COST_BITS-1:0];
    end
    if (state_q == ECN_FILL) begin
      for (int slot = 0; slot < MSG_LEN; slot++) begin
        if (FOUND_BITS'(slot) < count_q) begin
          result_q.pair[slot] <= list_q[slot];
        end else begin
          result_q.pair[slot].sym  <= filler[slot];
          result_q.pair[slot].cost <= missing_q;
        end
      end
      result_q.found <= count_q;
    end
  end

  assign done   = done_q;
  assign result = result_q;

`ifndef SYNTHESIS
  logic zero_head_q;

  always_ff @(posedge clk) begin
    if (start) zero_head_q <= u_pair[0].cost == '0 && v_pair[0].cost == '0;
  end

  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  // The checks skip time zero, where a random start state can show a clock edge before the
  // testbench has lowered rst_n.
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) start |-> state_q == ECN_IDLE)
  else $error("kl_ecn: operands loaded while an operation runs");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) state_q == ECN_WALK |-> $onehot(
      win
  ) && |(win & cur_live_q))
  else $error("kl_ecn: no live bubble won the race");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) done |-> kl_cnp_pkg::kl_msg_ok(
      result
  ))
  else $error("kl_ecn: result breaks the message rules");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    done && zero_head_q |-> result.pair[0].cost == '0)
  else $error("kl_ecn: result does not start at cost 0");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    done && result.found < FOUND_BITS'(MSG_LEN) |->
      result.pair[MSG_LEN-1].cost == missing_q)
  else $error("kl_ecn: fillers are not at the missing cost");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
