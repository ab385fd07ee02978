// Job queue
rtl/kl_pkg.sv
rtl/kl_jobq_fetch.sv
rtl/kl_jobq_cpl.sv
rtl/kl_jobq_arb.sv
rtl/kl_jobq.sv
