// Decoded output writer
rtl/kl_pkg.sv
rtl/kl_dma_fifo.sv
rtl/kl_pack_bytes.sv
rtl/kl_unload.sv
