# Cover check that the bounds of kl_dma_wr_order and kl_dma_wr_order_aw reach two whole requests
# of each client
[options]
mode cover
depth 20
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -G AddrBits=13 -G DataBits=32 -G MaxWrites=2 -G MaxBurst=2 -G LenBits=3 -G Clients=2 -G AwStall=0 -G WStall=0 -G BIdle=1 -G Prompt=1 --top kl_dma_wr_formal kl_pkg.sv kl_ram_pkg.sv kl_ram_1r1w.sv kl_dma_fifo.sv kl_dma_pick.sv kl_dma_wr_port.sv kl_dma_wr.sv kl_dma_wr_props.sv kl_dma_wr_formal.sv
prep -top kl_dma_wr_formal
cutpoint w:u_dut.*u_port.aligned
opt_clean
# Reads past the end of the three-entry FIFOs are left undriven, which breaks the trace of a
# counterexample, so they get free values after the memories are mapped to flops.
memory_map
setundef -undriven -anyseq w:*rdmux*
opt_clean
chformal -assert -remove
select -assert-count 2 c:two_each c:two_each_written %u

[files]
rtl/kl_pkg.sv
rtl/kl_ram_pkg.sv
rtl/kl_ram_1r1w.sv
rtl/kl_dma_fifo.sv
rtl/kl_dma_pick.sv
rtl/kl_dma_wr_port.sv
rtl/kl_dma_wr.sv
formal/kl_dma_wr_props.sv
formal/kl_dma_wr_formal.sv
