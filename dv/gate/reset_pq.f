rtl/ion_pq_pkg.sv
dv/model/fakeram7_256x32.sv
dv/model/fakeregfile_128x64.sv
dv/gate/tb_ion_gate_reset.sv
+define+ION_PQ
