// Symbol permutation
rtl/kl_pkg.sv
rtl/kl_gf_log.sv
rtl/kl_gf_exp.sv
rtl/kl_perm_scale.sv
rtl/kl_perm.sv
