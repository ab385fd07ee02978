// Systematic encoder
rtl/kl_pkg.sv
rtl/kl_gf_log.sv
rtl/kl_gf_exp.sv
rtl/kl_enc_fetch.sv
rtl/kl_enc_core.sv
rtl/kl_enc.sv
