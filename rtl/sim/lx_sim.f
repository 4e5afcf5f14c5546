rtl/sim/fakeregfile_64x64.sv
