// Rate matching and HARQ
rtl/kl_pkg.sv
rtl/kl_ram_pkg.sv
rtl/kl_ram_1r1w.sv
rtl/kl_ram_sp.sv
rtl/kl_dma_fifo.sv
rtl/kl_pack_bytes.sv
rtl/kl_ratematch_rx.sv
rtl/kl_ratematch_staging.sv
rtl/kl_ratematch_softbuf.sv
rtl/kl_ratematch_cost.sv
rtl/kl_ratematch_tx.sv
rtl/kl_ratematch.sv
