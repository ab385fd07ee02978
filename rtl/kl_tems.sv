// Trellis-EMS check node of one CNP lane. A row passes through three sets of registers
// in turn: the minima table while its inputs arrive, the extra column while the scan
// finds Q and R of every eta, and the output set while its edges are selected and sent.
// Each set is free for the next row as soon as the row moves on, and the command word of
// the shared sequencer says in every cycle what each set does.
module kl_tems
  import kl_pkg::*;
  import kl_tems_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG
) (
    input  logic         clk,
    input  logic         rst_n,
    input  kl_tems_cmd_t cmd,
    input  kl_pair_t     in_pair,
    output kl_pair_t     out_pair
);

  // Kept a class of its own in Verilator, so the 16 engines of a CNP share one copy of the code
  /* verilator no_inline_module */

  kl_tems_cmd_t cmd_q;
  kl_tems_table_t table_next;
  kl_sym_t [MAX_RW-1:0] in_z;
  kl_sym_t in_beta;
  kl_tems_columns_t columns;
  kl_sym_t [MAX_RW-1:0] scan_z;
  kl_sym_t scan_beta;

  if (Cfg.tems_out_delay != kl_tems_delay()) begin : g_delay_check
    $error("kl_tems: tems_out_delay must match the engine's pipeline");
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else begin
      cmd_q <= cmd;
    end
  end

  kl_tems_min #(
      .Cfg(Cfg)
  ) u_min (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd       (cmd_q),
      .in_pair   (in_pair),
      .table_next(table_next),
      .z         (in_z),
      .beta      (in_beta)
  );

  kl_tems_xcol #(
      .Cfg(Cfg)
  ) u_xcol (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd       (cmd_q),
      .table_next(table_next),
      .in_z      (in_z),
      .in_beta   (in_beta),
      .columns   (columns),
      .z         (scan_z),
      .beta      (scan_beta)
  );

  kl_tems_out #(
      .Cfg(Cfg)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd       (cmd_q),
      .in_columns(columns),
      .in_z      (scan_z),
      .in_beta   (scan_beta),
      .out_pair  (out_pair)
  );

endmodule
