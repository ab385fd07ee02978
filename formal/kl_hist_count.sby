# Unbounded proof by induction of the window reads of kl_hist against a reference counter, two codes and 3-bit counters
[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top kl_hist_formal kl_pkg.sv kl_ram_pkg.sv kl_ram_1r1w.sv kl_hist.sv kl_hist_props.sv kl_hist_lemmas.sv kl_hist_formal.sv
cutpoint w:*watch_seed
prep -top kl_hist_formal
select -set proved c:u_dut.u_props.hs_* c:u_dut.u_lemmas.hs_* %u
select -assert-count 9 @proved
chformal -assert -remove @proved %n

[files]
rtl/kl_pkg.sv
rtl/kl_ram_pkg.sv
rtl/kl_ram_1r1w.sv
rtl/kl_hist.sv
formal/kl_hist_props.sv
formal/kl_hist_lemmas.sv
formal/kl_hist_formal.sv
