[tasks]
order
data
return
return_induction
tags
progress

[options]
order: mode prove
order: depth 2
tags: mode prove
tags: depth 2
data: mode bmc
return: mode bmc
return_induction: mode prove
return_induction: depth 2
progress: mode bmc
data: depth 13
return: depth 12
progress: depth 20

[engines]
order: smtbmc bitwuzla
tags: smtbmc bitwuzla
data: abc bmc3
return: abc bmc3
return_induction: smtbmc bitwuzla
progress: abc bmc3

[script]
order: read_slang -D SYNTHESIS -D ION_FV_ORDER -D ION_FV_QUEUE_MAP -D ION_FV_INVARIANTS ion_pkg.sv ion_fifo.sv ion_ram_1r1w.sv ion_rob.sv ion_rob_fv.sv --top ion_rob_fv
data: read_slang -D SYNTHESIS -D ION_FV_DATA ion_pkg.sv ion_fifo.sv ion_ram_1r1w.sv ion_rob.sv ion_rob_fv.sv --top ion_rob_fv
return: read_slang -D SYNTHESIS -D ION_FV_RETURN -D ION_FV_QUEUE_MAP -D ION_FV_TAG_MAP -D ION_FV_RETURN_MAP ion_pkg.sv ion_fifo.sv ion_ram_1r1w.sv ion_rob.sv ion_rob_fv.sv --top ion_rob_fv
return_induction: read_slang -D SYNTHESIS -D ION_FV_RETURN -D ION_FV_QUEUE_MAP -D ION_FV_TAG_MAP -D ION_FV_RETURN_MAP -D ION_FV_INVARIANTS ion_pkg.sv ion_fifo.sv ion_ram_1r1w.sv ion_rob.sv ion_rob_fv.sv --top ion_rob_fv
tags: read_slang -D SYNTHESIS -D ION_FV_TAGS -D ION_FV_QUEUE_MAP -D ION_FV_TAG_MAP -D ION_FV_INVARIANTS ion_pkg.sv ion_fifo.sv ion_ram_1r1w.sv ion_rob.sv ion_rob_fv.sv --top ion_rob_fv
progress: read_slang -D SYNTHESIS -D ION_FV_PROGRESS ion_pkg.sv ion_fifo.sv ion_ram_1r1w.sv ion_rob.sv ion_rob_fv.sv --top ion_rob_fv
prep -top ion_rob_fv

[files]
../../rtl/ion_pkg.sv
../../rtl/lib/ion_fifo.sv
../../rtl/lib/ion_ram_1r1w.sv
../../rtl/ion_rob.sv
ion_rob_fv_sizes.svh
ion_rob_fv_env.svh
ion_rob_fv.sv
