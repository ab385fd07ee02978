# Unbounded proof by 4-induction that the T-EMS sequencer in kl_cnp gets accepts only for
# weights that fit, with EMS and T-EMS rows mixed, and so of its command times, register sets
# and fits; rows of either kind of weight 3 to 6, lead 32
[options]
mode prove
depth 4
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top kl_cnp_mix_formal -G EmsMaxDc=6 -G MaxDc=6 -G Lead=32 -G Engine=1 kl_pkg.sv kl_cnp_pkg.sv kl_tems_pkg.sv kl_cnp_rsv.sv kl_cnp_sched.sv kl_tems_sched.sv kl_tems_sched_props.sv kl_cnp_mix_formal.sv
prep -top kl_cnp_mix_formal
chformal -assume -assume2assert c:g_engine.u_tems_sched.u_props.env_accept
select -set proved c:g_engine.u_tems_sched.u_props.ts_* c:g_engine.u_tems_sched.u_props.tl_* c:g_engine.u_tems_sched.u_props.env_accept %u %u
select -assert-count 7 @proved
chformal -assert -remove @proved %n
select -assert-none t:$assume

[files]
rtl/kl_pkg.sv
rtl/kl_cnp_pkg.sv
rtl/kl_tems_pkg.sv
rtl/kl_cnp_rsv.sv
rtl/kl_cnp_sched.sv
rtl/kl_tems_sched.sv
formal/kl_tems_sched_props.sv
formal/kl_cnp_mix_formal.sv
