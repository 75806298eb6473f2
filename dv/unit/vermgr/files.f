rtl/ion_pkg.sv
rtl/lib/ion_fifo.sv
rtl/lib/ion_ram_1r1w.sv
rtl/ion_vermgr.sv
dv/unit/vermgr/tb_vermgr.sv
