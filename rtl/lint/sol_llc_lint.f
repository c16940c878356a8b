+define+SYNTHESIS
-f rtl/sol_llc.f
rtl/lint/bbox/fakeram7_256x256.sv
rtl/lint/bbox/fakeram7_256x32.sv
rtl/lint/bbox/fakeram7_256x34.sv
rtl/lint/bbox/fakeregfile_128x64.sv
rtl/lint/bbox/fakeregfile_64x64.sv
rtl/lint/bbox/fakeregfile_32x46.sv
