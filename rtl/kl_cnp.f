// Check-node processors
rtl/kl_pkg.sv
rtl/kl_ram_pkg.sv
rtl/kl_cnp_pkg.sv
rtl/kl_ram_1r1w.sv
rtl/kl_ecn.sv
rtl/kl_cnp_rsv.sv
rtl/kl_cnp_sched.sv
rtl/kl_cnp_proc.sv
rtl/kl_cnp.sv
