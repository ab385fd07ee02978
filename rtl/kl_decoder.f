// Layered decoder core with its datapath units
rtl/kl_pkg.sv
rtl/kl_ram_pkg.sv
rtl/kl_ram_sp.sv
rtl/kl_ram_1r1w.sv
-f rtl/kl_intrinsic.f
-f rtl/kl_vnu.f
-f rtl/kl_perm.f
-f rtl/kl_cnp.f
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
rtl/kl_decoder.sv
