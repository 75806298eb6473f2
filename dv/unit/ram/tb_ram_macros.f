+define+ION_ASAP7_MACROS
dv/model/fakeregfile_128x64.sv
dv/model/fakeregfile_32x46.sv
rtl/lib/ion_ram_1r1w.sv
dv/unit/ram/tb_ram.sv
