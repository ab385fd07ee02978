// Register block and code table
rtl/kl_pkg.sv
rtl/kl_ram_pkg.sv
rtl/kl_ram_1r1w.sv
rtl/kl_gf_log.sv
rtl/kl_gf_exp.sv
rtl/kl_regs_axil.sv
rtl/kl_regs_irq.sv
rtl/kl_regs_commit.sv
rtl/kl_regs_code.sv
rtl/kl_regs.sv
