rtl/macros/glj_regfile_model.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeram7_2048x39.sv
