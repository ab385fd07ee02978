`verilator_config

// kl_pkg and kl_ram_pkg hold constants for every unit, and each unit uses only some
lint_off -rule UNUSEDPARAM -file "*kl_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*kl_ram_pkg.sv"
