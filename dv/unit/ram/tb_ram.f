rtl/lib/ion_ram_1r1w.sv
dv/unit/ram/tb_ram.sv
