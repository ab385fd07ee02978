# Bounded proof of kl_jobq with one job, one HARQ slot and one ring, deep enough for a decode job to go from allocation to the retire of its record
[options]
mode bmc
depth 16
timeout 300

[engines]
abc bmc3

[script]
read_slang -D FORMAL -G Jobs=1 -G Slots=1 -G Rings=1 --top kl_jobq_formal kl_pkg.sv kl_jobq_fetch.sv kl_jobq_cpl.sv kl_jobq_arb.sv kl_jobq.sv kl_jobq_props.sv kl_jobq_formal.sv
prep -top kl_jobq_formal
cutpoint w:u_dut.alloc_valid w:u_dut.alloc_job w:u_dut.alloc_ring w:u_dut.arrive_valid w:u_dut.arrive_job w:u_dut.arrive_good w:u_dut.arrive_drop w:u_dut.arrive_status w:u_dut.arrive_ring w:u_dut.arrive_index w:u_dut.arrive_desc
opt_clean
select -assert-count 12 c:u_dut.u_props.jq_*

[files]
rtl/kl_pkg.sv
rtl/kl_jobq_fetch.sv
rtl/kl_jobq_cpl.sv
rtl/kl_jobq_arb.sv
rtl/kl_jobq.sv
formal/kl_jobq_props.sv
formal/kl_jobq_formal.sv
