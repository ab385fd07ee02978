# Unbounded proof of the slot valid bits, job handshake and clear after reset of kl_ratematch_softbuf
[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -D FORMAL --top kl_ratematch_softbuf_formal kl_pkg.sv kl_ram_pkg.sv kl_ram_sp.sv kl_ratematch_softbuf.sv kl_ratematch_softbuf_props.sv kl_ratematch_softbuf_formal.sv
prep -top kl_ratematch_softbuf_formal
select -set proved c:u_dut.u_props.sb_valid_rise c:u_dut.u_props.sb_accept c:u_dut.u_props.sb_clear c:u_dut.u_props.sb_clear_first %u
select -assert-count 4 @proved
chformal -assert -remove @proved %n

[files]
rtl/kl_pkg.sv
rtl/kl_ram_pkg.sv
rtl/kl_ram_sp.sv
rtl/kl_ratematch_softbuf.sv
formal/kl_ratematch_softbuf_props.sv
formal/kl_ratematch_softbuf_formal.sv
