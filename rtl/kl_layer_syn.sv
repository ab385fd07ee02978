// Syndrome pass of one decoder slot. It walks the layers, passes and entries of the code
// one per cycle, reads the 16 decisions of each entry through the rotation, multiplies
// them by the coefficient and accumulates the 16 check values of the row group. At the
// end of each row group the nonzero checks are added to the weight.
module kl_layer_syn
  import kl_pkg::*;
  import kl_layer_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                            clk,
    input  logic                            rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // the pass uses only the code's shape
    input  kl_slot_cfg_t                    cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            start,
    input  logic                            cancel,
    output logic          [ ENTRY_BITS-1:0] ent_index,
    input  kl_link_t                        ent_link,
    output logic                            rd_en,
    output kl_bank_addr_t                   rd_addr,
    input  kl_sym_t       [      LANES-1:0] rd_data,
    output logic                            reading,
    output logic                            done,
    output logic          [WEIGHT_BITS-1:0] weight
);

  localparam int unsigned Stages = 4;
  localparam int unsigned CountBits = $clog2(LANES + 1);

  typedef struct packed {
    logic first;
    logic last;
    logic final_entry;
  } mark_t;

  logic walk_q;
  logic [ROW_BITS-1:0] layer_q;
  logic [PASS_BITS-1:0] pass_q;
  logic [RW_BITS-1:0] edge_q;
  logic [RW_BITS-1:0] dc;
  mark_t mark;

  logic [Stages-1:0] valid_q;
  mark_t [Stages-1:0] mark_q;
  kl_link_t link_q;
  logic [PASS_BITS-1:0] link_pass_q;
  logic [BEAT_BITS-1:0] rotation;
  kl_bank_addr_t addr;
  logic [BEAT_BITS-1:0] rotation_q;
  logic [BEAT_BITS-1:0] rotation_hold_q;
  kl_sym_t [2:0] coef_q;
  kl_sym_t [LANES-1:0] lanes;
  kl_sym_t [LANES-1:0] lanes_q;
  kl_sym_t [LANES-1:0] check;
  kl_sym_t [LANES-1:0] acc_q;
  logic [LANES-1:0] nonzero_q;
  logic count_q;
  logic finish_q;
  logic [CountBits-1:0] count;
  logic [LANES-1:0] unused_shorten;
  logic unused;

  // walk over layers, passes and entries
  assign dc = {1'b0, layer_q} < (ROW_BITS + 1)'(MAX_MB) ? cfg.row_weight[layer_q] : '0;
  assign ent_index = ({1'b0, layer_q} < (ROW_BITS + 1)'(MAX_MB) ? cfg.row_base[layer_q] : '0) +
      ENTRY_BITS'(edge_q);
  assign mark.first = edge_q == '0;
  assign mark.last = edge_q == dc - 1'b1;
  assign mark.final_entry = mark.last && {1'b0, pass_q} == cfg.q - 1'b1 &&
      {1'b0, layer_q} == cfg.mb - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q  <= 1'b0;
      layer_q <= '0;
      pass_q  <= '0;
      edge_q  <= '0;
    end else if (cancel) begin
      walk_q <= 1'b0;
    end else if (start) begin
      walk_q  <= 1'b1;
      layer_q <= '0;
      pass_q  <= '0;
      edge_q  <= '0;
    end else if (walk_q) begin
      if (mark.last) begin
        edge_q <= '0;
        if ({1'b0, pass_q} == cfg.q - 1'b1) begin
          pass_q  <= '0;
          layer_q <= layer_q + 1'b1;
          if (mark.final_entry) walk_q <= 1'b0;
        end else begin
          pass_q <= pass_q + 1'b1;
        end
      end else begin
        edge_q <= edge_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      count_q  <= 1'b0;
      finish_q <= 1'b0;
    end else if (cancel) begin
      valid_q  <= '0;
      count_q  <= 1'b0;
      finish_q <= 1'b0;
    end else begin
      valid_q  <= {valid_q[Stages-2:0], walk_q};
      count_q  <= valid_q[Stages-1] && mark_q[Stages-1].last;
      finish_q <= valid_q[Stages-1] && mark_q[Stages-1].final_entry;
    end
  end

  always_ff @(posedge clk) begin
    mark_q      <= {mark_q[Stages-2:0], mark};
    link_q      <= ent_link;
    link_pass_q <= pass_q;
  end

  // bank words of the entry
  kl_layer_index #(
      .Cfg(Cfg)
  ) u_index (
      .clk     (clk),
      .col     (link_q.col),
      .pass    (link_pass_q),
      .shift   (link_q.shift),
      .z       (cfg.z),
      .q       (cfg.q),
      .k       ('0),
      .info    ('0),
      .rotation(rotation),
      .addr    (addr),
      .shorten (unused_shorten)
  );

  always_ff @(posedge clk) begin
    rd_addr         <= addr;
    rotation_q      <= rotation;
    rotation_hold_q <= rotation_q;
    coef_q          <= {coef_q[1:0], link_q.coef};
  end

  assign rd_en = valid_q[1];

  // rotate, multiply and accumulate
  kl_layer_rot #(
      .Cfg    (Cfg),
      .Width  (GF_BITS),
      .ToBanks(1'b0)
  ) u_rot (
      .rotation(rotation_hold_q),
      .in      (rd_data),
      .out     (lanes)
  );

  always_ff @(posedge clk) begin
    lanes_q <= lanes;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    kl_sym_t product;
    assign product = kl_gf_mul(lanes_q[lane], coef_q[2]);
    assign check[lane] = mark_q[Stages-1].first ? product : acc_q[lane] ^ product;
  end

  always_ff @(posedge clk) begin
    if (valid_q[Stages-1]) acc_q <= check;
    for (int lane = 0; lane < LANES; lane++) begin
      nonzero_q[lane] <= check[lane] != '0;
    end
  end

  // weight
  always_comb begin
    count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      count = count + CountBits'(nonzero_q[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight <= '0;
      done   <= 1'b0;
    end else begin
      done <= finish_q && !cancel;
      if (start) begin
        weight <= '0;
      end else if (count_q) begin
        weight <= weight + WEIGHT_BITS'(count);
      end
    end
  end

  assign reading = walk_q || |valid_q[1:0];
  assign unused = ^{
      unused_shorten,
      link_q.half,
      link_q.three,
      link_q.other_lo,
      link_q.other_hi,
      link_q.upper
  };

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !walk_q && valid_q == '0)
  else $error("kl_layer_syn: syndrome pass started while the last one runs");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
