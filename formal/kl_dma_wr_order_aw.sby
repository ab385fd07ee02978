# Bounded proof, 16 cycles from reset, of the AW and W bursts of the reduced kl_dma_wr of
# kl_dma_wr_order
[options]
mode bmc
depth 16
timeout 600

[engines]
# signal correspondence first merges the registers of the checks with those of the design
abc scorr; dc2; bmc3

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
select -set proved c:u_dut.u_props.wr_aw_order c:u_dut.u_props.wr_w_len %u
select -assert-count 2 @proved
chformal -assert -remove @proved %n
chformal -cover -remove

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
