// GF(64) discrete logarithm by constant table, with a flag for the zero symbol
module kl_gf_log
  import kl_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG
    /* verilator lint_on UNUSEDPARAM */
) (
    input  kl_sym_t sym,
    output kl_sym_t log,
    output logic    zero
);

  localparam int unsigned Order = GF_SIZE - 1;

  typedef kl_sym_t log_table_t[GF_SIZE];

  function automatic log_table_t build_log_table();
    log_table_t table_out;
    table_out[0] = '0;
    for (int unsigned power = 0; power < Order; power++) begin
      table_out[kl_gf_exp(power)] = kl_sym_t'(power);
    end
    return table_out;
  endfunction

  localparam log_table_t LogTable = build_log_table();

  assign log  = LogTable[sym];
  assign zero = sym == '0;

endmodule
