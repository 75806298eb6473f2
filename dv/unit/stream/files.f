rtl/ion_pkg.sv
rtl/ion_stream_pkg.sv
rtl/lib/ion_fifo.sv
rtl/ion_stream_fetch.sv
rtl/ion_stream_walk.sv
rtl/ion_stream_addr.sv
rtl/ion_stream.sv
dv/unit/stream/tb_stream.sv
