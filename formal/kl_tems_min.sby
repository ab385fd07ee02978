# Unbounded proof by induction of the minima table of kl_tems_min, one watched eta of 63, full size
[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top kl_tems_min_formal kl_pkg.sv kl_tems_pkg.sv kl_tems_min.sv kl_tems_min_props.sv kl_tems_min_formal.sv
cutpoint w:*watch_seed
prep -top kl_tems_min_formal
select -set proved c:u_dut.u_props.tm_* c:u_dut.u_props.tl_* %u
select -assert-count 18 @proved
chformal -assert -remove @proved %n

[files]
rtl/kl_pkg.sv
rtl/kl_tems_pkg.sv
rtl/kl_tems_min.sv
formal/kl_tems_min_props.sv
formal/kl_tems_min_formal.sv
