// Decision path of the variable node unit
rtl/kl_pkg.sv
rtl/kl_vnu_lookup.sv
rtl/kl_vnu_ctl.sv
rtl/kl_vnu_dec.sv
