# Bounded proof, 232 cycles from reset, of the message hazards of kl_layer_sched in
# one decoder slot with the code of 3 block rows and 3 columns of weight 3, Z = 16, without aborts
[options]
mode bmc
depth 232
timeout 600

[engines]
abc scorr; dc2; bmc3

[script]
read_slang -D FORMAL -G Layers=3 -G Columns=3 -G MaxDc=3 -G Slots=1 -G Code=9'h1ff -G Aborts=0 --top kl_layer_sched_formal kl_pkg.sv kl_layer_pkg.sv kl_layer_index.sv kl_layer_rot.sv kl_layer_sched.sv kl_layer_front.sv kl_layer_back.sv kl_layer_syn.sv kl_layer_sched_props.sv kl_layer_sched_formal.sv
prep -top kl_layer_sched_formal
select -set proved c:u_props.ls_fe_read* c:u_props.ls_be_read* c:u_props.ls_msg_write %u %u
select -assert-count 5 @proved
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
