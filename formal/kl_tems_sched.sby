# Unbounded proof by 4-induction of the command times, register sets and fits of kl_tems_sched, rows of weight 3 to 6, lead 32
[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top kl_tems_sched_formal -G MaxDc=6 -G Lead=32 kl_pkg.sv kl_tems_pkg.sv kl_tems_sched.sv kl_tems_sched_props.sv kl_tems_sched_formal.sv
prep -top kl_tems_sched_formal
select -set proved c:u_dut.u_props.ts_* c:u_dut.u_props.tl_* %u
select -assert-count 6 @proved
chformal -assert -remove @proved %n

[files]
rtl/kl_pkg.sv
rtl/kl_tems_pkg.sv
rtl/kl_tems_sched.sv
formal/kl_tems_sched_props.sv
formal/kl_tems_sched_formal.sv
