+define+ION_BUILD_Q
rtl/ion_pkg.sv
dv/model/fakeregfile_128x64.sv
dv/model/fakeregfile_32x46.sv
dv/gate/tb_ion_gate_reset.sv
