[tasks]
progress
once

[options]
mode prove
once: depth 2

[engines]
progress: abc pdr
once: smtbmc bitwuzla

[script]
progress: read_slang -D SYNTHESIS -D ION_FV_PROGRESS ion_pkg.sv ion_fifo.sv ion_ctrl_fetch.sv ion_ctrl_fetch_fv.sv --top ion_ctrl_fetch_fv
once: read_slang -D SYNTHESIS -D ION_FV_ONCE ion_pkg.sv ion_fifo.sv ion_ctrl_fetch.sv ion_ctrl_fetch_fv.sv --top ion_ctrl_fetch_fv
prep -top ion_ctrl_fetch_fv

[files]
../../rtl/ion_pkg.sv
../../rtl/lib/ion_fifo.sv
../../rtl/ion_ctrl_fetch.sv
ion_ctrl_fetch_fv.sv
