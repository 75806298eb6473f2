rtl/lib/ion_fifo.sv
dv/unit/fifo/tb_fifo.sv
