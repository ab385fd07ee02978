# Bounded proof of the slot writes and responses of kl_ratematch_softbuf, 40 cycles past the 768 of the slot clear
[options]
mode bmc
depth 808
timeout 300

[engines]
abc bmc3

[script]
read_slang -D FORMAL --top kl_ratematch_softbuf_formal kl_pkg.sv kl_ram_pkg.sv kl_ram_sp.sv kl_ratematch_softbuf.sv kl_ratematch_softbuf_props.sv kl_ratematch_softbuf_formal.sv
prep -top kl_ratematch_softbuf_formal
select -set proved c:u_dut.u_props.sb_write_slot c:u_dut.u_props.sb_response %u
select -assert-count 2 @proved
chformal -assert -remove @proved %n

[files]
rtl/kl_pkg.sv
rtl/kl_ram_pkg.sv
rtl/kl_ram_sp.sv
rtl/kl_ratematch_softbuf.sv
formal/kl_ratematch_softbuf_props.sv
formal/kl_ratematch_softbuf_formal.sv
