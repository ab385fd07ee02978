// Check-node scheduler and its reservation table, for synthesis and layout on their own
rtl/kl_pkg.sv
rtl/kl_cnp_pkg.sv
rtl/kl_cnp_rsv.sv
rtl/kl_cnp_sched.sv
