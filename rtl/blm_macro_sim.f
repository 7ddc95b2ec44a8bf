// Simulation models of the ASAP7 fakeram macros
rtl/macro/fakeram7_64x256.sv
rtl/macro/fakeram7_256x34.sv
rtl/macro/fakeram7_64x28.sv
rtl/macro/fakeram7_256x256.sv
