# Bounded proof, 12 cycles from reset, of the write bursts, W beats and responses of kl_dma_wr
[options]
mode bmc
depth 12
timeout 1500

[engines]
abc bmc3

[script]
read_slang -D FORMAL --top kl_dma_wr_formal kl_pkg.sv kl_ram_pkg.sv kl_ram_1r1w.sv kl_dma_fifo.sv kl_dma_pick.sv kl_dma_wr_port.sv kl_dma_wr.sv kl_dma_wr_props.sv kl_dma_wr_formal.sv
prep -top kl_dma_wr_formal
cutpoint w:u_dut.*u_port.aligned
opt_clean
# Reads past the end of the three-entry FIFOs are left undriven, which breaks the trace of a
# counterexample, so they get free values after the memories are mapped to flops.
memory_map
setundef -undriven -anyseq w:*rdmux*
opt_clean
select -set proved c:u_dut.u_props.wr_burst_shape c:u_dut.u_props.wr_w_stable c:u_dut.u_props.wr_outstanding c:u_dut.u_props.wr_w_len c:u_dut.u_props.wr_aw_order c:u_dut.u_props.wr_capacity c:u_dut.u_props.g_rsp_check* %u %u %u %u %u %u
select -assert-count 9 @proved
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
