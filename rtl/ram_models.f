// Simulation models of the ASAP7 macros, for builds with +define+KL_ASAP7_MACROS
rtl/ram_models/kl_fakeram_model.sv
rtl/ram_models/kl_fakeregfile_model.sv
rtl/ram_models/fakeram7_256x256.sv
rtl/ram_models/fakeram7_64x256.sv
rtl/ram_models/fakeram7_128x64.sv
rtl/ram_models/fakeram7_256x32.sv
rtl/ram_models/fakeram7_2048x39.sv
rtl/ram_models/fakeram7_64x28.sv
rtl/ram_models/fakeregfile_128x64.sv
rtl/ram_models/fakeregfile_64x64.sv
rtl/ram_models/fakeregfile_32x46.sv
