${HN_ROOT}/rtl/sim/hn_sim_fakeram.sv
${HN_ROOT}/rtl/sim/hn_sim_fakeregfile.sv
${HN_ROOT}/rtl/sim/fakeram7_64x256.sv
${HN_ROOT}/rtl/sim/fakeram7_256x256.sv
${HN_ROOT}/rtl/sim/fakeram7_256x32.sv
${HN_ROOT}/rtl/sim/fakeram7_2048x39.sv
${HN_ROOT}/rtl/sim/fakeram7_128x64.sv
${HN_ROOT}/rtl/sim/fakeregfile_32x46.sv
${HN_ROOT}/rtl/sim/fakeregfile_64x64.sv
${HN_ROOT}/rtl/sim/fakeregfile_128x64.sv
