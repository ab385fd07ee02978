// Shipped build of klatovy_ldpc, in dependency order
rtl/kl_pkg.sv
rtl/kl_ram_pkg.sv
rtl/kl_cnp_pkg.sv
rtl/kl_tems_pkg.sv
rtl/kl_layer_pkg.sv
rtl/kl_ram_sp.sv
rtl/kl_ram_1r1w.sv
rtl/kl_sync_reset.sv
rtl/kl_gf_log.sv
rtl/kl_gf_exp.sv
rtl/kl_intrinsic.sv
rtl/kl_vnu_lookup.sv
rtl/kl_vnu_sort4.sv
rtl/kl_vnu_top16.sv
rtl/kl_vnu_ctl.sv
rtl/kl_vnu_msg.sv
rtl/kl_vnu_dec.sv
rtl/kl_vnu.sv
rtl/kl_perm_scale.sv
rtl/kl_perm.sv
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
rtl/kl_dma_fifo.sv
rtl/kl_dma_pick.sv
rtl/kl_dma_rd.sv
rtl/kl_dma_wr_port.sv
rtl/kl_dma_wr.sv
rtl/kl_dma.sv
rtl/kl_pack_bytes.sv
rtl/kl_ratematch_staging.sv
rtl/kl_ratematch_rx.sv
rtl/kl_ratematch_softbuf.sv
rtl/kl_ratematch_cost.sv
rtl/kl_ratematch_tx.sv
rtl/kl_ratematch.sv
rtl/kl_unload.sv
rtl/kl_enc_fetch.sv
rtl/kl_enc_core.sv
rtl/kl_enc.sv
rtl/kl_regs_axil.sv
rtl/kl_regs_code.sv
rtl/kl_regs_commit.sv
rtl/kl_regs_irq.sv
rtl/kl_regs.sv
rtl/kl_jobq_fetch.sv
rtl/kl_jobq_cpl.sv
rtl/kl_jobq_arb.sv
rtl/kl_jobq.sv
rtl/kl_hist.sv
rtl/klatovy_ldpc.sv
