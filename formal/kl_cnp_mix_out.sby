# Unbounded proof by 3-induction of the output times of kl_cnp_sched with EMS and T-EMS rows mixed, both of weight 3 and 4, lead 1, free engine fit
[options]
mode prove
depth 3
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top kl_cnp_mix_formal -G EmsMaxDc=4 -G MaxDc=4 -G Lead=1 kl_pkg.sv kl_cnp_pkg.sv kl_tems_pkg.sv kl_cnp_rsv.sv kl_cnp_sched.sv kl_tems_sched.sv kl_tems_cnp_rsv_props.sv kl_cnp_mix_props.sv kl_cnp_mix_formal.sv
prep -top kl_cnp_mix_formal
select -set proved c:u_dut.u_mix.cm_* c:u_dut.u_rsv.u_tems_props.tc_* %u
select -assert-count 11 @proved
chformal -assert -remove @proved %n

[files]
rtl/kl_pkg.sv
rtl/kl_cnp_pkg.sv
rtl/kl_tems_pkg.sv
rtl/kl_cnp_rsv.sv
rtl/kl_cnp_sched.sv
rtl/kl_tems_sched.sv
formal/kl_tems_cnp_rsv_props.sv
formal/kl_cnp_mix_props.sv
formal/kl_cnp_mix_formal.sv
