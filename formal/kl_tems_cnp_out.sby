# Unbounded proof by 4-induction of the T-EMS output times of kl_cnp_sched, T-EMS rows alone of weight 3 to 6, lead 32
[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top kl_tems_cnp_out_formal -G EmsMaxDc=3 -G MaxDc=6 -G Lead=32 kl_pkg.sv kl_cnp_pkg.sv kl_cnp_rsv.sv kl_cnp_sched.sv kl_tems_cnp_rsv_props.sv kl_tems_cnp_out_props.sv kl_tems_cnp_out_formal.sv
prep -top kl_tems_cnp_out_formal
select -set proved c:u_dut.u_tems_out.to_* c:u_dut.u_rsv.u_tems_props.tc_* %u
select -assert-count 9 @proved
chformal -assert -remove @proved %n

[files]
rtl/kl_pkg.sv
rtl/kl_cnp_pkg.sv
rtl/kl_cnp_rsv.sv
rtl/kl_cnp_sched.sv
formal/kl_tems_cnp_rsv_props.sv
formal/kl_tems_cnp_out_props.sv
formal/kl_tems_cnp_out_formal.sv
