# Check that the one trace of the kl_layer_sched_tems build with a single frame holds a pass on the
# lower and on the higher other half of a weight-3 edge and reads a written message by cycle 266
[options]
mode bmc
depth 270
timeout 600

[engines]
abc scorr; dc2; bmc3

[script]
read_slang -D FORMAL -G Layers=3 -G Columns=3 -G MaxDc=3 -G Slots=1 -G Code=9'h1ff -G Tems=1 -G ReachBy=266 --top kl_layer_sched_formal kl_pkg.sv kl_layer_pkg.sv kl_layer_index.sv kl_layer_rot.sv kl_layer_sched.sv kl_layer_front.sv kl_layer_back.sv kl_layer_syn.sv kl_layer_sched_props.sv kl_layer_sched_formal.sv
prep -top kl_layer_sched_formal
select -set proved c:g_reached.ls_reached
select -assert-count 1 @proved
chformal -assert -remove @proved %n
chformal -cover -remove

[files]
rtl/kl_pkg.sv
rtl/kl_layer_pkg.sv
rtl/kl_layer_index.sv
rtl/kl_layer_rot.sv
rtl/kl_layer_sched.sv
rtl/kl_layer_front.sv
rtl/kl_layer_back.sv
rtl/kl_layer_syn.sv
formal/kl_layer_sched_props.sv
formal/kl_layer_sched_formal.sv
