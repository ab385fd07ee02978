// T-EMS sequencer, for synthesis on its own
rtl/kl_pkg.sv
rtl/kl_tems_pkg.sv
rtl/kl_tems_sched.sv
