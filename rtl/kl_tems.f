// Trellis-EMS engine of one lane, for synthesis on its own
rtl/kl_pkg.sv
rtl/kl_tems_pkg.sv
rtl/kl_vnu_sort4.sv
rtl/kl_vnu_top16.sv
rtl/kl_tems_min.sv
rtl/kl_tems_lane.sv
rtl/kl_tems_eta.sv
rtl/kl_tems_xcol.sv
rtl/kl_tems_out.sv
rtl/kl_tems.sv
