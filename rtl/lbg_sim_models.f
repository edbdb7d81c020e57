// Behavioural models of the ASAP7 macros, for simulation only
rtl/macro_models/fakeram7_256x256.sv
rtl/macro_models/fakeram7_128x64.sv
rtl/macro_models/fakeram7_256x32.sv
rtl/macro_models/fakeregfile_64x64.sv
rtl/macro_models/fakeregfile_128x64.sv
