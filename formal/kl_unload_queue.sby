# Unbounded proof of the request queue of kl_unload, jobs of up to 48 symbols
[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -D FORMAL --top kl_unload_formal kl_pkg.sv kl_dma_fifo.sv kl_pack_bytes.sv kl_unload.sv kl_unload_props.sv kl_unload_formal.sv
prep -top kl_unload_formal
cutpoint w:u_dut.u_pack.held_q
opt_clean
select -set proved c:u_dut.u_props.ul_capacity c:u_dut.u_props.ul_rsp_stable %u
select -assert-count 2 @proved
chformal -assert -remove @proved %n

[files]
rtl/kl_pkg.sv
rtl/kl_dma_fifo.sv
rtl/kl_pack_bytes.sv
rtl/kl_unload.sv
formal/kl_unload_props.sv
formal/kl_unload_formal.sv
