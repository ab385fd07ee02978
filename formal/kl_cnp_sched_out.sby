# Unbounded proof by 4-induction of the output port and output times of kl_cnp_sched, EMS rows of weight 3 to 12, lead 2
[options]
mode prove
depth 4
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D KL_CNP_EMS_ONLY --top kl_cnp_sched_formal -G MaxDc=12 -G Lead=2 kl_pkg.sv kl_cnp_pkg.sv kl_cnp_rsv.sv kl_cnp_sched.sv kl_cnp_sched_props.sv kl_cnp_sched_lemmas.sv kl_cnp_sched_formal.sv
prep -top kl_cnp_sched_formal
select -set proved c:u_dut.u_props.cs_out_port c:u_dut.u_props.cs_out_time c:u_dut.u_props.cs_out_due c:u_dut.u_lemmas.cs_* %u %u %u
select -assert-count 13 @proved
chformal -assert -remove @proved %n

[files]
rtl/kl_pkg.sv
rtl/kl_cnp_pkg.sv
rtl/kl_cnp_rsv.sv
rtl/kl_cnp_sched.sv
formal/kl_cnp_sched_props.sv
formal/kl_cnp_sched_lemmas.sv
formal/kl_cnp_sched_formal.sv
