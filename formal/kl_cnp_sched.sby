# Bounded proof, 87 cycles from reset, of the input port and ECN units of kl_cnp_sched, rows of either kind and weight 3 or 4, lead 2
[options]
mode bmc
depth 87
timeout 600

[engines]
# signal correspondence first merges the registers of the checks with those of the design
abc scorr; dc2; bmc3

[script]
read_slang -D FORMAL --top kl_cnp_sched_formal -G MaxDc=4 -G Lead=2 kl_pkg.sv kl_cnp_pkg.sv kl_cnp_rsv.sv kl_cnp_sched.sv kl_cnp_sched_props.sv kl_cnp_sched_formal.sv
prep -top kl_cnp_sched_formal
select -set proved c:u_dut.u_props.cs_input c:u_dut.u_props.cs_fwd_unit c:u_dut.u_props.cs_bwd_unit c:u_dut.u_props.cs_merge_unit %u %u %u
select -assert-count 4 @proved
chformal -assert -remove @proved %n

[files]
rtl/kl_pkg.sv
rtl/kl_cnp_pkg.sv
rtl/kl_cnp_rsv.sv
rtl/kl_cnp_sched.sv
formal/kl_cnp_sched_props.sv
formal/kl_cnp_sched_formal.sv
