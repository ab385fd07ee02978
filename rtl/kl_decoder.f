// Layered decoder core with its datapath units
rtl/kl_pkg.sv
rtl/kl_ram_pkg.sv
rtl/kl_ram_sp.sv
rtl/kl_ram_1r1w.sv
// intrinsic costs
rtl/kl_intrinsic.sv
// variable node unit
rtl/kl_vnu_lookup.sv
rtl/kl_vnu_sort4.sv
rtl/kl_vnu_top16.sv
rtl/kl_vnu_ctl.sv
rtl/kl_vnu_msg.sv
rtl/kl_vnu_dec.sv
rtl/kl_vnu.sv
// symbol permutation
rtl/kl_gf_log.sv
rtl/kl_gf_exp.sv
rtl/kl_perm_scale.sv
rtl/kl_perm.sv
// check-node processors
rtl/kl_cnp_pkg.sv
rtl/kl_tems_pkg.sv
rtl/kl_ecn.sv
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
// layer scheduler and memories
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
