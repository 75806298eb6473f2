[tasks]
page
completion

[options]
mode prove
completion: depth 4

[engines]
page: abc pdr
completion: smtbmc bitwuzla

[script]
page: read_slang -D SYNTHESIS -D ION_FV_PAGE ion_pkg.sv ion_fifo.sv ion_memport.sv ion_memport_fv.sv --top ion_memport_fv
completion: read_slang -D SYNTHESIS -D ION_FV_COMPLETION ion_pkg.sv ion_fifo.sv ion_memport.sv ion_memport_fv.sv --top ion_memport_fv
prep -top ion_memport_fv

[files]
../../rtl/ion_pkg.sv
../../rtl/lib/ion_fifo.sv
../../rtl/ion_memport.sv
ion_memport_fv.sv
