// GF(64) antilogarithm of a sum of two logarithms (0 to 124) by constant table
module kl_gf_exp
  import kl_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic    [GF_BITS:0] power,
    output kl_sym_t             sym
);

  localparam int unsigned Entries = 2 * GF_SIZE;

  typedef kl_sym_t exp_table_t[Entries];

  // Index the table with the raw sum so no modulo 63 sits in the path
  function automatic exp_table_t build_exp_table();
    exp_table_t table_out;
    for (int unsigned power_index = 0; power_index < Entries; power_index++) begin
      table_out[power_index] = kl_gf_exp(power_index);
    end
    return table_out;
  endfunction

  localparam exp_table_t ExpTable = build_exp_table();

  assign sym = ExpTable[power];

endmodule
