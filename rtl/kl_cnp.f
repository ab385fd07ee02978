// Check-node processors with their EMS and T-EMS engines
rtl/kl_pkg.sv
rtl/kl_ram_pkg.sv
rtl/kl_cnp_pkg.sv
rtl/kl_tems_pkg.sv
rtl/kl_ram_1r1w.sv
rtl/kl_ecn.sv
rtl/kl_vnu_sort4.sv
rtl/kl_vnu_top16.sv
rtl/kl_tems_min.sv
rtl/kl_tems_lane.sv
rtl/kl_tems_eta.sv
rtl/kl_tems_xcol.sv
rtl/kl_tems_out.sv
rtl/kl_tems.sv
rtl/kl_tems_sched.sv
rtl/kl_cnp_rsv.sv
rtl/kl_cnp_sched.sv
rtl/kl_cnp_proc.sv
rtl/kl_cnp.sv
