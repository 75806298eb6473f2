[tasks]
depth4
depth3

[options]
mode prove

[engines]
abc pdr

[script]
depth4: read_slang -D SYNTHESIS ion_fifo.sv ion_fifo_fv.sv --top ion_fifo_fv -G Depth=4
depth3: read_slang -D SYNTHESIS ion_fifo.sv ion_fifo_fv.sv --top ion_fifo_fv -G Depth=3
prep -top ion_fifo_fv

[files]
../../rtl/lib/ion_fifo.sv
ion_fifo_fv.sv
