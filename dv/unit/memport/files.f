rtl/ion_pkg.sv
rtl/lib/ion_fifo.sv
rtl/ion_memport.sv
dv/unit/memport/tb_memport.sv
