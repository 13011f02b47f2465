rtl/macro/fakeram7_128x64.sv
rtl/macro/fakeram7_2048x39.sv
rtl/macro/fakeram7_256x256.sv
rtl/macro/fakeram7_256x32.sv
rtl/macro/fakeram7_256x34.sv
rtl/macro/fakeram7_64x21.sv
rtl/macro/fakeram7_64x25.sv
rtl/macro/fakeram7_64x256.sv
rtl/macro/fakeram7_64x28.sv
rtl/macro/fakeram_256x128.sv
rtl/macro/fakeram_256x64.sv
rtl/macro/fakeram_32x46.sv
rtl/macro/fakeram_512x8.sv
rtl/macro/fakeram_64x20.sv
rtl/macro/fakeram_64x22.sv
rtl/macro/fakeregfile_32x46.sv
rtl/macro/fakeregfile_64x64.sv
