# Unbounded proof that kl_ratematch_rx hands a job on as OK only after a clean fetch
[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -D FORMAL --top kl_ratematch_rx_formal kl_pkg.sv kl_ratematch_rx.sv kl_ratematch_rx_props.sv kl_ratematch_rx_formal.sv
prep -top kl_ratematch_rx_formal
select -assert-count 2 c:u_dut.u_props.rx_*

[files]
rtl/kl_pkg.sv
rtl/kl_ratematch_rx.sv
formal/kl_ratematch_rx_props.sv
formal/kl_ratematch_rx_formal.sv
