# Cover check that the build and bound of kl_dma_rd_order reach two whole requests of each client
[options]
mode cover
depth 18
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -G AddrBits=13 -G DataBits=32 -G MaxReads=2 -G MaxBurst=2 -G LenBits=3 -G Clients=2 -G ArStall=0 -G RIdle=1 --top kl_dma_rd_formal kl_pkg.sv kl_ram_pkg.sv kl_ram_1r1w.sv kl_dma_fifo.sv kl_dma_pick.sv kl_dma_rd.sv kl_dma_rd_props.sv kl_dma_rd_formal.sv
prep -top kl_dma_rd_formal
cutpoint w:u_dut.aligned
opt_clean
memory_map
setundef -undriven -anyseq w:*rdmux*
opt_clean
chformal -assert -remove
select -assert-count 1 c:two_each

[files]
rtl/kl_pkg.sv
rtl/kl_ram_pkg.sv
rtl/kl_ram_1r1w.sv
rtl/kl_dma_fifo.sv
rtl/kl_dma_pick.sv
rtl/kl_dma_rd.sv
formal/kl_dma_rd_props.sv
formal/kl_dma_rd_formal.sv
