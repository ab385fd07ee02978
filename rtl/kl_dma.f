// AXI4 manager
rtl/kl_pkg.sv
rtl/kl_ram_pkg.sv
rtl/kl_ram_1r1w.sv
rtl/kl_dma_fifo.sv
rtl/kl_dma_pick.sv
rtl/kl_dma_rd.sv
rtl/kl_dma_wr_port.sv
rtl/kl_dma_wr.sv
rtl/kl_dma.sv
