// Layered decoder core, the frame side (kl_layer) around one datapath of intrinsic
// costs, variable nodes, permutation and check nodes of both kinds (EMS and T-EMS)
module kl_decoder
  import kl_pkg::*;
  import kl_layer_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter type req_t = kl_dec_req_t,
    parameter type unload_t = kl_unload_req_t
) (
    input  logic           clk,
    input  logic           rst_n,
    input  kl_code_table_t codes,
    output kl_entry_req_t  entry_req,
    output logic           entry_req_valid,
    input  logic           entry_req_ready,
    input  kl_entry_rsp_t  entry_rsp,
    input  logic           entry_rsp_valid,
    input  kl_ctx_wr_t     ctx_wr,
    input  logic           ctx_wr_valid,
    input  kl_ctx_start_t  ctx_start,
    input  kl_cost_wr_t    cost_wr,
    input  logic           cost_wr_valid,
    output logic           cost_wr_ready,
    output logic           cost_wr_idle,
    input  req_t           dec_req,
    input  logic           dec_req_valid,
    output logic           dec_req_ready,
    /* verilator lint_off SYMRSVDWORD */  // the port name is fixed by the block's interface
    input  kl_abort_t      abort,
    /* verilator lint_on SYMRSVDWORD */
    output kl_ctx_free_t   ctx_free,
    output unload_t        unload_req,
    output logic           unload_req_valid,
    input  logic           unload_req_ready,
    output kl_sym_beat_t   unload_data,
    output logic           unload_data_valid,
    input  logic           unload_data_ready,
    output logic           busy
);

  // message path
  kl_lane_ctl_t msg_intr_ctl;
  kl_vn_llr_t [LANES-1:0] msg_intr_llr;
  logic msg_intr_costs;
  kl_lane_costs_t msg_intr_cost;
  kl_lane_ctl_t msg_cost_ctl;
  kl_lane_costs_t msg_cost;
  kl_msg_t [LANES-1:0] msg_other;
  logic [LANES-1:0] msg_uniform;
  kl_msg_t [LANES-1:0] msg_other2;
  logic [LANES-1:0] msg_uniform2;
  logic [LANES-1:0] msg_shorten;
  kl_cost_t msg_offset;
  kl_lane_ctl_t vn_ctl;
  kl_lane_pairs_t vn_pair;
  kl_sym_t mul_coef;
  kl_lane_ctl_t cn_in_ctl;
  kl_lane_pairs_t cn_in_pair;
  kl_cost_t cnp_offset;
  logic rsv_valid;
  logic [RW_BITS-1:0] rsv_dc;
  kl_cnp_kind_t rsv_kind;
  logic rsv_ready;
  kl_lane_ctl_t cnp_ctl;
  kl_lane_pairs_t cnp_pair;
  kl_found_t [LANES-1:0] cnp_found;
  kl_lane_ctl_t div_ctl;
  kl_lane_pairs_t div_pair;
  kl_found_t [LANES-1:0] div_found;
  kl_sym_t div_coef;
  kl_lane_ctl_t quot_ctl;
  kl_lane_pairs_t quot_pair;
  kl_found_t [LANES-1:0] quot_found;

  // decision path
  kl_lane_ctl_t dec_intr_ctl;
  kl_vn_llr_t [LANES-1:0] dec_intr_llr;
  logic dec_intr_costs;
  kl_lane_costs_t dec_intr_cost;
  kl_lane_ctl_t dec_cost_ctl;
  kl_lane_costs_t dec_cost;
  kl_msg_t [LANES-1:0] dec_new;
  kl_msg_t [LANES-1:0] dec_other;
  logic [LANES-1:0] dec_uniform;
  kl_msg_t [LANES-1:0] dec_other2;
  logic [LANES-1:0] dec_uniform2;
  logic [LANES-1:0] dec_shorten;
  kl_cost_t dec_offset;
  kl_lane_ctl_t dec_ctl;
  kl_sym_t [LANES-1:0] dec_sym;

  kl_layer #(
      .Cfg     (Cfg),
      .req_t   (req_t),
      .unload_t(unload_t),
      .Lead    (LEAD)
  ) u_layer (
      .clk              (clk),
      .rst_n            (rst_n),
      .codes            (codes),
      .entry_req        (entry_req),
      .entry_req_valid  (entry_req_valid),
      .entry_req_ready  (entry_req_ready),
      .entry_rsp        (entry_rsp),
      .entry_rsp_valid  (entry_rsp_valid),
      .ctx_wr           (ctx_wr),
      .ctx_wr_valid     (ctx_wr_valid),
      .ctx_start        (ctx_start),
      .cost_wr          (cost_wr),
      .cost_wr_valid    (cost_wr_valid),
      .cost_wr_ready    (cost_wr_ready),
      .cost_wr_idle     (cost_wr_idle),
      .dec_req          (dec_req),
      .dec_req_valid    (dec_req_valid),
      .dec_req_ready    (dec_req_ready),
      .abort            (abort),
      .ctx_free         (ctx_free),
      .unload_req       (unload_req),
      .unload_req_valid (unload_req_valid),
      .unload_req_ready (unload_req_ready),
      .unload_data      (unload_data),
      .unload_data_valid(unload_data_valid),
      .unload_data_ready(unload_data_ready),
      .busy             (busy),
      .msg_intr_ctl     (msg_intr_ctl),
      .msg_intr_llr     (msg_intr_llr),
      .msg_intr_costs   (msg_intr_costs),
      .msg_intr_cost    (msg_intr_cost),
      .msg_other        (msg_other),
      .msg_uniform      (msg_uniform),
      .msg_other2       (msg_other2),
      .msg_uniform2     (msg_uniform2),
      .msg_shorten      (msg_shorten),
      .msg_offset       (msg_offset),
      .mul_coef         (mul_coef),
      .rsv_valid        (rsv_valid),
      .rsv_dc           (rsv_dc),
      .rsv_kind         (rsv_kind),
      .rsv_ready        (rsv_ready),
      .cnp_offset       (cnp_offset),
      .cnp_ctl          (cnp_ctl),
      .cnp_pair         (cnp_pair),
      .cnp_found        (cnp_found),
      .div_ctl          (div_ctl),
      .div_pair         (div_pair),
      .div_found        (div_found),
      .div_coef         (div_coef),
      .quot_ctl         (quot_ctl),
      .quot_pair        (quot_pair),
      .quot_found       (quot_found),
      .dec_intr_ctl     (dec_intr_ctl),
      .dec_intr_llr     (dec_intr_llr),
      .dec_intr_costs   (dec_intr_costs),
      .dec_intr_cost    (dec_intr_cost),
      .dec_new          (dec_new),
      .dec_other        (dec_other),
      .dec_uniform      (dec_uniform),
      .dec_other2       (dec_other2),
      .dec_uniform2     (dec_uniform2),
      .dec_shorten      (dec_shorten),
      .dec_offset       (dec_offset),
      .dec_ctl          (dec_ctl),
      .dec_sym          (dec_sym)
  );

  kl_intrinsic #(
      .Cfg(Cfg)
  ) u_msg_intrinsic (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_ctl  (msg_intr_ctl),
      .in_llr  (msg_intr_llr),
      .in_costs(msg_intr_costs),
      .in_cost (msg_intr_cost),
      .out_ctl (msg_cost_ctl),
      .out_cost(msg_cost)
  );

  kl_intrinsic #(
      .Cfg(Cfg)
  ) u_dec_intrinsic (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_ctl  (dec_intr_ctl),
      .in_llr  (dec_intr_llr),
      .in_costs(dec_intr_costs),
      .in_cost (dec_intr_cost),
      .out_ctl (dec_cost_ctl),
      .out_cost(dec_cost)
  );

  kl_vnu #(
      .Cfg(Cfg)
  ) u_vnu (
      .clk            (clk),
      .rst_n          (rst_n),
      .msg_in_ctl     (msg_cost_ctl),
      .msg_in_cost    (msg_cost),
      .msg_in_other   (msg_other),
      .msg_in_uniform (msg_uniform),
      .msg_in_other2  (msg_other2),
      .msg_in_uniform2(msg_uniform2),
      .msg_in_shorten (msg_shorten),
      .msg_in_offset  (msg_offset),
      .msg_out_ctl    (vn_ctl),
      .msg_out_pair   (vn_pair),
      .dec_in_ctl     (dec_cost_ctl),
      .dec_in_cost    (dec_cost),
      .dec_in_new     (dec_new),
      .dec_in_other   (dec_other),
      .dec_in_uniform (dec_uniform),
      .dec_in_other2  (dec_other2),
      .dec_in_uniform2(dec_uniform2),
      .dec_in_shorten (dec_shorten),
      .dec_in_offset  (dec_offset),
      .dec_out_ctl    (dec_ctl),
      .dec_out_sym    (dec_sym)
  );

  kl_perm #(
      .Cfg(Cfg)
  ) u_perm (
      .clk          (clk),
      .rst_n        (rst_n),
      .mul_in_ctl   (vn_ctl),
      .mul_in_pair  (vn_pair),
      .mul_in_coef  (mul_coef),
      .mul_out_ctl  (cn_in_ctl),
      .mul_out_pair (cn_in_pair),
      .div_in_ctl   (div_ctl),
      .div_in_pair  (div_pair),
      .div_in_found (div_found),
      .div_in_coef  (div_coef),
      .div_out_ctl  (quot_ctl),
      .div_out_pair (quot_pair),
      .div_out_found(quot_found)
  );

  kl_cnp #(
      .Cfg (Cfg),
      .Lead(LEAD)
  ) u_cnp (
      .clk      (clk),
      .rst_n    (rst_n),
      .rsv_valid(rsv_valid),
      .rsv_dc   (rsv_dc),
      .rsv_kind (rsv_kind),
      .rsv_ready(rsv_ready),
      .in_ctl   (cn_in_ctl),
      .in_pair  (cn_in_pair),
      .in_offset(cnp_offset),
      .out_ctl  (cnp_ctl),
      .out_pair (cnp_pair),
      .out_found(cnp_found)
  );

endmodule
