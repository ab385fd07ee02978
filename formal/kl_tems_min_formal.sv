// Proof harness of the T-EMS minima table with a free command word and free inputs
module kl_tems_min_formal
  import kl_pkg::*;
  import kl_tems_pkg::*;
(
    input logic         clk,
    input kl_tems_cmd_t cmd,
    input kl_pair_t     in_pair
);

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  kl_tems_table_t table_next;
  kl_sym_t [MAX_RW-1:0] z;
  kl_sym_t beta;

  kl_tems_min u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd       (cmd),
      .in_pair   (in_pair),
      .table_next(table_next),
      .z         (z),
      .beta      (beta)
  );

endmodule
