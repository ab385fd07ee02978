// Proof harness of the check-node reservation with rows of both kinds and free neighbours
module kl_tems_cnp_rsv_formal
  import kl_pkg::*;
  import kl_cnp_pkg::*;
#(
    parameter int unsigned EmsMaxDc = 12,
    parameter int unsigned MaxDc = 24,
    parameter int unsigned Lead = 32
) (
    input logic                         clk,
    input logic                         rsv_valid,
    input logic         [  RW_BITS-1:0] rsv_dc,
    input kl_cnp_kind_t                 rsv_kind,
    input logic      [(1<<RW_BITS)-1:0] tems_fits,
    input logic                         tems_room,
    input logic                         out_go,
    input logic         [STORE_BITS-1:0] out_ptr
);

  function automatic kl_cfg_t formal_cfg();
    kl_cfg_t cfg;
    cfg = KL_CFG;
    cfg.ems_max_row_weight = EmsMaxDc;
    cfg.max_row_weight = MaxDc;
    return cfg;
  endfunction

  localparam kl_cfg_t Cfg = formal_cfg();
  localparam int unsigned TimeBits = kl_cnp_time_bits(Cfg.min_row_weight, EmsMaxDc, Lead);

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  logic rsv_ready;
  logic [STORE_SLOTS-1:0] store_valid;
  logic [STORE_SLOTS-1:0][RW_BITS-1:0] store_dc;
  logic [STORE_SLOTS-1:0][TimeBits-1:0] store_age;
  logic [STORE_SLOTS-1:0] fwd_hit;
  logic [STORE_SLOTS-1:0] bwd_hit;
  logic [STORE_SLOTS-1:0] merge_hit;
  logic [STORE_SLOTS-1:0] out_hit;

  kl_cnp_rsv #(
      .Cfg (Cfg),
      .Lead(Lead)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .rsv_valid  (rsv_valid),
      .rsv_dc     (rsv_dc),
      .rsv_kind   (rsv_kind),
      .rsv_ready  (rsv_ready),
      .tems_fits  (tems_fits),
      .tems_room  (tems_room),
      .out_go     (out_go),
      .out_ptr    (out_ptr),
      .store_valid(store_valid),
      .store_dc   (store_dc),
      .store_age  (store_age),
      .fwd_hit    (fwd_hit),
      .bwd_hit    (bwd_hit),
      .merge_hit  (merge_hit),
      .out_hit    (out_hit)
  );

endmodule
