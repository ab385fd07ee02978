# Bounded proof, 12 cycles from reset, of the DMA traffic and responses of kl_unload, jobs of up to 48 symbols
[options]
mode bmc
depth 12
timeout 300

[engines]
abc bmc3

[script]
read_slang -D FORMAL --top kl_unload_formal kl_pkg.sv kl_dma_fifo.sv kl_pack_bytes.sv kl_unload.sv kl_unload_props.sv kl_unload_formal.sv
prep -top kl_unload_formal
cutpoint w:u_dut.u_pack.held_q
opt_clean
select -set proved c:u_dut.u_props.ul_dma_request c:u_dut.u_props.ul_dma_data c:u_dut.u_props.ul_response %u %u
select -assert-count 3 @proved
chformal -assert -remove @proved %n

[files]
rtl/kl_pkg.sv
rtl/kl_dma_fifo.sv
rtl/kl_pack_bytes.sv
rtl/kl_unload.sv
formal/kl_unload_props.sv
formal/kl_unload_formal.sv
