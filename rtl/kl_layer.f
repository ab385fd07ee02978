// Layer scheduler and memories of the decoder, for synthesis and layout on their own
rtl/kl_pkg.sv
rtl/kl_ram_pkg.sv
rtl/kl_ram_sp.sv
rtl/kl_ram_1r1w.sv
rtl/kl_layer_pkg.sv
rtl/kl_layer_index.sv
rtl/kl_layer_rot.sv
rtl/kl_layer_mem.sv
rtl/kl_layer_jobs.sv
rtl/kl_layer_sched.sv
rtl/kl_layer_front.sv
rtl/kl_layer_back.sv
rtl/kl_layer_syn.sv
rtl/kl_layer_out.sv
rtl/kl_layer.sv
