// Variable node unit: the message path and the decision path side by side
module kl_vnu
  import kl_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  kl_lane_ctl_t               msg_in_ctl,
    input  kl_lane_costs_t             msg_in_cost,
    input  kl_msg_t        [LANES-1:0] msg_in_other,
    input  logic           [LANES-1:0] msg_in_uniform,
    input  kl_msg_t        [LANES-1:0] msg_in_other2,
    input  logic           [LANES-1:0] msg_in_uniform2,
    input  logic           [LANES-1:0] msg_in_shorten,
    input  kl_cost_t                   msg_in_offset,
    output kl_lane_ctl_t               msg_out_ctl,
    output kl_lane_pairs_t             msg_out_pair,
    input  kl_lane_ctl_t               dec_in_ctl,
    input  kl_lane_costs_t             dec_in_cost,
    input  kl_msg_t        [LANES-1:0] dec_in_new,
    input  kl_msg_t        [LANES-1:0] dec_in_other,
    input  logic           [LANES-1:0] dec_in_uniform,
    input  kl_msg_t        [LANES-1:0] dec_in_other2,
    input  logic           [LANES-1:0] dec_in_uniform2,
    input  logic           [LANES-1:0] dec_in_shorten,
    input  kl_cost_t                   dec_in_offset,
    output kl_lane_ctl_t               dec_out_ctl,
    output kl_sym_t        [LANES-1:0] dec_out_sym
);

  kl_vnu_msg #(
      .Cfg(Cfg)
  ) u_msg (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_ctl     (msg_in_ctl),
      .in_cost    (msg_in_cost),
      .in_other   (msg_in_other),
      .in_uniform (msg_in_uniform),
      .in_other2  (msg_in_other2),
      .in_uniform2(msg_in_uniform2),
      .in_shorten (msg_in_shorten),
      .in_offset  (msg_in_offset),
      .out_ctl    (msg_out_ctl),
      .out_pair   (msg_out_pair)
  );

  kl_vnu_dec #(
      .Cfg(Cfg)
  ) u_dec (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_ctl     (dec_in_ctl),
      .in_cost    (dec_in_cost),
      .in_new     (dec_in_new),
      .in_other   (dec_in_other),
      .in_uniform (dec_in_uniform),
      .in_other2  (dec_in_other2),
      .in_uniform2(dec_in_uniform2),
      .in_shorten (dec_in_shorten),
      .in_offset  (dec_in_offset),
      .out_ctl    (dec_out_ctl),
      .out_sym    (dec_out_sym)
  );

endmodule
