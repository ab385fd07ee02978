// Keeps the 16 best of a VN's 64 candidates and streams them out best first.
// Each beat merges a sorted group of four into the sorted list of the groups
// before it in one cycle. The group's symbols are all higher than those in
// the list, so an equal cost keeps the list entry ahead and only costs are
// compared. The finished list moves to an output shift register, which lets
// the next VN's merges start at once.
module kl_vnu_top16
  import kl_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                          clk,
    input  logic                          merge,
    input  logic                          first,
    input  logic     [BEAT_BITS-1:0]      group_beat,
    input  kl_cost_t [          3:0]      in_cost,
    input  logic     [          3:0][1:0] in_index,
    input  logic                          in_shorten,
    input  logic                          load_out,
    input  logic     [BEAT_BITS-1:0]      out_index,
    output kl_pair_t                      out_pair
);

  localparam int unsigned Group = 4;

  typedef kl_pair_t [MSG_LEN-1:0] list_t;

  kl_pair_t [Group-1:0] group;
  list_t list_q;
  logic [MSG_LEN-1:0] live_q;
  list_t list_next;
  logic [MSG_LEN-1:0] live_next;
  logic [MSG_LEN-1:0][Group-1:0] group_ahead;
  logic shorten_q;
  list_t stream_q;
  kl_cost_t base_q;
  logic stream_shorten_q;

  for (genvar j = 0; j < Group; j++) begin : g_group
    assign group[j].sym  = {group_beat, in_index[j]};
    assign group[j].cost = in_cost[j];
  end

  // group_ahead[i][j]: group entry j goes ahead of list entry i
  always_comb begin
    for (int i = 0; i < MSG_LEN; i++) begin
      for (int j = 0; j < Group; j++) begin
        group_ahead[i][j] = !live_q[i] || in_cost[j] < list_q[i].cost;
      end
    end
  end

  // Both rows of group_ahead are thermometer codes, so each position takes exactly one entry
  always_comb begin
    for (int position = 0; position < MSG_LEN; position++) begin
      list_next[position] = '0;
      live_next[position] = 1'b0;
      for (int shift = 0; shift <= Group; shift++) begin
        int i;
        i = position - shift;
        if (i >= 0) begin
          if ((shift == 0 || group_ahead[i][shift-1]) && (shift == Group || !group_ahead[i][shift])) begin
            list_next[position] = list_next[position] | list_q[i];
            live_next[position] = live_next[position] | live_q[i];
          end
        end
      end
      for (int j = 0; j < Group; j++) begin
        int i;
        i = position - j;
        if (i >= 0) begin
          if ((i == 0 || !group_ahead[i-1][j]) && group_ahead[i][j]) begin
            list_next[position] = list_next[position] | group[j];
            live_next[position] = 1'b1;
          end
        end
      end
    end
  end

  // merge loop
  always_ff @(posedge clk) begin
    if (first) begin
      list_q    <= list_t'(group);
      live_q    <= MSG_LEN'({Group{1'b1}});
      shorten_q <= in_shorten;
    end else if (merge) begin
      list_q <= list_next;
      live_q <= live_next;
    end
  end

  // output shift register
  always_ff @(posedge clk) begin
    if (load_out) begin
      stream_q         <= list_q;
      base_q           <= list_q[0].cost;
      stream_shorten_q <= shorten_q;
    end else begin
      stream_q <= stream_q >> $bits(kl_pair_t);
    end
  end

  always_ff @(posedge clk) begin
    if (stream_shorten_q) begin
      out_pair.sym  <= kl_sym_t'(out_index);
      out_pair.cost <= out_index == '0 ? '0 : kl_cost_t'(COST_MAX);
    end else begin
      out_pair.sym  <= stream_q[0].sym;
      out_pair.cost <= stream_q[0].cost - base_q;
    end
  end

endmodule
