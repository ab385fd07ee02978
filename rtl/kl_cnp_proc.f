// One check-node processor, for synthesis and layout on its own
rtl/kl_pkg.sv
rtl/kl_ram_pkg.sv
rtl/kl_cnp_pkg.sv
rtl/kl_ram_1r1w.sv
rtl/kl_ecn.sv
rtl/kl_cnp_proc.sv
