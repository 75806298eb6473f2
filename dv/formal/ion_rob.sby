[tasks]
order
data
return
tags
progress

[options]
mode bmc
order: depth 15
data: depth 14
return: depth 12
tags: depth 15
progress: depth 20

[engines]
abc bmc3

[script]
order: read_slang -D SYNTHESIS -D ION_FV_ORDER ion_pkg.sv ion_fifo.sv ion_ram_1r1w.sv ion_rob.sv ion_rob_fv.sv --top ion_rob_fv
data: read_slang -D SYNTHESIS -D ION_FV_DATA ion_pkg.sv ion_fifo.sv ion_ram_1r1w.sv ion_rob.sv ion_rob_fv.sv --top ion_rob_fv
return: read_slang -D SYNTHESIS -D ION_FV_RETURN ion_pkg.sv ion_fifo.sv ion_ram_1r1w.sv ion_rob.sv ion_rob_fv.sv --top ion_rob_fv
tags: read_slang -D SYNTHESIS -D ION_FV_TAGS ion_pkg.sv ion_fifo.sv ion_ram_1r1w.sv ion_rob.sv ion_rob_fv.sv --top ion_rob_fv
progress: read_slang -D SYNTHESIS -D ION_FV_PROGRESS ion_pkg.sv ion_fifo.sv ion_ram_1r1w.sv ion_rob.sv ion_rob_fv.sv --top ion_rob_fv
prep -top ion_rob_fv

[files]
../../rtl/ion_pkg.sv
../../rtl/lib/ion_fifo.sv
../../rtl/lib/ion_ram_1r1w.sv
../../rtl/ion_rob.sv
ion_rob_fv.sv
