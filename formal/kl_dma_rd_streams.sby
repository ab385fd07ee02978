# Bounded proof, 11 cycles from reset, of the read bursts and client streams of kl_dma_rd
[options]
mode bmc
depth 11
timeout 600

[engines]
abc bmc3

[script]
read_slang -D FORMAL --top kl_dma_rd_formal kl_pkg.sv kl_ram_pkg.sv kl_ram_1r1w.sv kl_dma_fifo.sv kl_dma_pick.sv kl_dma_rd.sv kl_dma_rd_props.sv kl_dma_rd_formal.sv
prep -top kl_dma_rd_formal
cutpoint w:u_dut.aligned
opt_clean
# Reads past the end of the three-entry FIFOs are left undriven, which breaks the trace of a
# counterexample, so they get free values after the memories are mapped to flops.
memory_map
setundef -undriven -anyseq w:*rdmux*
opt_clean
select -set proved c:u_dut.u_props.rd_outstanding c:u_dut.u_props.rd_ar_order c:u_dut.u_props.rd_capacity c:u_dut.u_props.g_stream* %u %u %u
select -assert-count 6 @proved
chformal -assert -remove @proved %n
chformal -cover -remove

[files]
rtl/kl_pkg.sv
rtl/kl_ram_pkg.sv
rtl/kl_ram_1r1w.sv
rtl/kl_dma_fifo.sv
rtl/kl_dma_pick.sv
rtl/kl_dma_rd.sv
formal/kl_dma_rd_props.sv
formal/kl_dma_rd_formal.sv
