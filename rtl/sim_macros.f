rtl/sim/fakeram7_2048x39.sv
rtl/sim/fakeram7_256x32.sv
rtl/sim/fakeram7_64x256.sv
