// Variable node unit
rtl/kl_pkg.sv
rtl/kl_vnu_lookup.sv
rtl/kl_vnu_sort4.sv
rtl/kl_vnu_top16.sv
rtl/kl_vnu_ctl.sv
rtl/kl_vnu_msg.sv
rtl/kl_vnu_dec.sv
rtl/kl_vnu.sv
