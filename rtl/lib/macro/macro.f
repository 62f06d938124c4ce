rtl/lib/macro/fakeram_256x64.sv
rtl/lib/macro/fakeram_512x8.sv
rtl/lib/macro/fakeregfile_128x64.sv
