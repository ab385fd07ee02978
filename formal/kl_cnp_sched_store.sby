# Unbounded proof by 4-induction of the row store lifetime of kl_cnp_sched, EMS rows of weight 3 to 12, lead 32
[options]
mode prove
timeout 300
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D KL_CNP_EMS_ONLY --top kl_cnp_sched_formal -G MaxDc=12 -G Lead=32 kl_pkg.sv kl_cnp_pkg.sv kl_cnp_rsv.sv kl_cnp_sched.sv kl_cnp_sched_props.sv kl_cnp_sched_store.sv kl_cnp_sched_formal.sv
prep -top kl_cnp_sched_formal
select -set proved c:u_dut.u_store.cs_*
select -assert-count 10 @proved
chformal -assert -remove @proved %n

[files]
rtl/kl_pkg.sv
rtl/kl_cnp_pkg.sv
rtl/kl_cnp_rsv.sv
rtl/kl_cnp_sched.sv
formal/kl_cnp_sched_props.sv
formal/kl_cnp_sched_store.sv
formal/kl_cnp_sched_formal.sv
