rtl/macros/yf_fakeram_model.sv
rtl/macros/yf_fakeregfile_model.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeregfile_64x64.sv
