# Cover check that the build and bound of kl_cnp_sched reach a second start of each ECN unit
[options]
mode cover
depth 87
timeout 600

[engines]
smtbmc yices

[script]
# T-EMS rows use no ECN unit, so the covers need EMS rows only, and the search is faster without
# the other kind
read_slang -D FORMAL -D KL_CNP_EMS_ONLY --top kl_cnp_sched_formal -G MaxDc=4 -G Lead=2 kl_pkg.sv kl_cnp_pkg.sv kl_cnp_rsv.sv kl_cnp_sched.sv kl_cnp_sched_props.sv kl_cnp_sched_formal.sv
prep -top kl_cnp_sched_formal
chformal -assert -remove
select -assert-count 3 c:second_*

[files]
rtl/kl_pkg.sv
rtl/kl_cnp_pkg.sv
rtl/kl_cnp_rsv.sv
rtl/kl_cnp_sched.sv
formal/kl_cnp_sched_props.sv
formal/kl_cnp_sched_formal.sv
