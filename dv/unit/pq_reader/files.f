rtl/ion_pq_pkg.sv
rtl/ion_pq_reader_pkg.sv
rtl/lib/ion_fifo.sv
rtl/lib/ion_ram_1r1w.sv
rtl/ion_pq_reader_seg.sv
rtl/ion_pq_reader_issue.sv
rtl/ion_pq_reader_release.sv
rtl/ion_pq_reader.sv
rtl/ion_pq_memport.sv
dv/unit/pq_reader/tb_pq_reader.sv
