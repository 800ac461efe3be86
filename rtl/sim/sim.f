rtl/sim/edy_sim_sram.sv
rtl/sim/fakeram7_64x21.sv
rtl/sim/fakeram7_64x25.sv
rtl/sim/fakeram7_64x28.sv
rtl/sim/fakeram7_128x64.sv
rtl/sim/fakeram7_256x32.sv
rtl/sim/fakeram7_256x34.sv
rtl/sim/fakeram7_64x256.sv
rtl/sim/fakeram7_256x256.sv
rtl/sim/fakeram7_2048x39.sv
