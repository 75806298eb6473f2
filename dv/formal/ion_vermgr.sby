[tasks]
hold
events
commit
queue

[options]
mode prove
events: depth 2

[engines]
hold: abc pdr
commit: abc pdr
queue: abc pdr
events: smtbmc bitwuzla

[script]
hold: read_slang -D SYNTHESIS -D ION_FV_HOLD ion_pkg.sv ion_fifo.sv ion_ram_1r1w.sv ion_vermgr.sv ion_vermgr_fv.sv --top ion_vermgr_fv
events: read_slang -D SYNTHESIS -D ION_FV_EVENTS ion_pkg.sv ion_fifo.sv ion_ram_1r1w.sv ion_vermgr.sv ion_vermgr_fv.sv --top ion_vermgr_fv
commit: read_slang -D SYNTHESIS -D ION_FV_COMMIT ion_pkg.sv ion_fifo.sv ion_ram_1r1w.sv ion_vermgr.sv ion_vermgr_fv.sv --top ion_vermgr_fv
queue: read_slang -D SYNTHESIS -D ION_FV_QUEUE ion_pkg.sv ion_fifo.sv ion_ram_1r1w.sv ion_vermgr.sv ion_vermgr_fv.sv --top ion_vermgr_fv
prep -top ion_vermgr_fv

[files]
../../rtl/ion_pkg.sv
../../rtl/lib/ion_fifo.sv
../../rtl/lib/ion_ram_1r1w.sv
../../rtl/ion_vermgr.sv
ion_vermgr_fv.sv
