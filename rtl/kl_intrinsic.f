// Intrinsic costs
rtl/kl_pkg.sv
rtl/kl_intrinsic.sv
