[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS ion_pkg.sv ion_fifo.sv ion_ctrl_admit.sv ion_ctrl_admit_fv.sv --top ion_ctrl_admit_fv
prep -top ion_ctrl_admit_fv

[files]
../../rtl/ion_pkg.sv
../../rtl/lib/ion_fifo.sv
../../rtl/ion_ctrl_admit.sv
ion_ctrl_admit_fv.sv
