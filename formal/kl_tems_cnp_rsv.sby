# Unbounded proof by 2-induction of the shared ports of kl_cnp_rsv, EMS rows of weight 3 to 12 and T-EMS rows of 3 to 24, lead 32
[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top kl_tems_cnp_rsv_formal -G EmsMaxDc=12 -G MaxDc=24 -G Lead=32 kl_pkg.sv kl_cnp_pkg.sv kl_cnp_rsv.sv kl_tems_cnp_rsv_props.sv kl_tems_cnp_rsv_formal.sv
prep -top kl_tems_cnp_rsv_formal
select -set proved c:u_dut.u_tems_props.tc_*
select -assert-count 4 @proved
chformal -assert -remove @proved %n

[files]
rtl/kl_pkg.sv
rtl/kl_cnp_pkg.sv
rtl/kl_cnp_rsv.sv
formal/kl_tems_cnp_rsv_props.sv
formal/kl_tems_cnp_rsv_formal.sv
