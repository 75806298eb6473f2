rtl/ion_pkg.sv
rtl/lib/ion_fifo.sv
rtl/lib/ion_ram_1r1w.sv
rtl/ion_rob.sv
dv/unit/rob/tb_rob_if.sv
dv/unit/rob/tb_rob_pkg.sv
dv/unit/rob/tb_rob.sv
