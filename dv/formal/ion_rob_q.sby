[tasks]
stream
slots
order
data
progress
reach

[options]
stream: mode prove
stream: depth 2
slots: mode prove
slots: depth 2
order: mode bmc
order: depth 14
data: mode bmc
data: depth 14
progress: mode bmc
progress: depth 17
reach: mode cover
reach: depth 16

[engines]
stream: smtbmc bitwuzla
slots: smtbmc bitwuzla
order: abc bmc3
data: abc bmc3
progress: abc bmc3
reach: smtbmc bitwuzla

[script]
stream: read_slang -D SYNTHESIS -D ION_FV_STREAM ion_pkg.sv ion_fifo.sv ion_ram_1r1w.sv ion_rob.sv ion_rob_q_fv.sv --top ion_rob_q_fv
slots: read_slang -D SYNTHESIS -D ION_FV_STREAM -D ION_FV_SLOTS ion_pkg.sv ion_fifo.sv ion_ram_1r1w.sv ion_rob.sv ion_rob_q_fv.sv --top ion_rob_q_fv
order: read_slang -D SYNTHESIS -D ION_FV_ORDER ion_pkg.sv ion_fifo.sv ion_ram_1r1w.sv ion_rob.sv ion_rob_q_fv.sv --top ion_rob_q_fv
data: read_slang -D SYNTHESIS -D ION_FV_DATA ion_pkg.sv ion_fifo.sv ion_ram_1r1w.sv ion_rob.sv ion_rob_q_fv.sv --top ion_rob_q_fv
progress: read_slang -D SYNTHESIS -D ION_FV_PROGRESS ion_pkg.sv ion_fifo.sv ion_ram_1r1w.sv ion_rob.sv ion_rob_q_fv.sv --top ion_rob_q_fv
reach: read_slang -D SYNTHESIS -D ION_FV_COVER ion_pkg.sv ion_fifo.sv ion_ram_1r1w.sv ion_rob.sv ion_rob_q_fv.sv --top ion_rob_q_fv
prep -top ion_rob_q_fv

[files]
../../rtl/ion_pkg.sv
../../rtl/lib/ion_fifo.sv
../../rtl/lib/ion_ram_1r1w.sv
../../rtl/ion_rob.sv
ion_rob_fv_sizes.svh
ion_rob_fv_env.svh
ion_rob_q_fv.sv
