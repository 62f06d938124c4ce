rtl/lib/macro/fakeram_256x64.sv
rtl/lib/macro/fakeram_512x8.sv
rtl/lib/macro/fakeregfile_64x64.sv
rtl/lib/macro/ICGx2_ASAP7_75t_R.sv
