# Every task is bounded, and its depth in cycles is the one below. Each run
# starts from any idle state of the unit, so pointers, lanes and buffer
# contents start anywhere.
[tasks]
order
data
reserve
progress
reach

[options]
mode bmc
order: depth 9
data: depth 7
reserve: depth 6
progress: depth 10
reach: mode cover
reach: depth 10

[engines]
smtbmc bitwuzla

[script]
order: read_slang -D SYNTHESIS -D ION_FV_IDLE_START -D ION_FV_ORDER ion_pq_pkg.sv ion_pq_reader_pkg.sv ion_fifo.sv ion_ram_1r1w.sv ion_pq_reader_release.sv ion_pq_reader_release_fv.sv --top ion_pq_reader_release_fv
data: read_slang -D SYNTHESIS -D ION_FV_IDLE_START -D ION_FV_DATA ion_pq_pkg.sv ion_pq_reader_pkg.sv ion_fifo.sv ion_ram_1r1w.sv ion_pq_reader_release.sv ion_pq_reader_release_fv.sv --top ion_pq_reader_release_fv
reserve: read_slang -D SYNTHESIS -D ION_FV_IDLE_START -D ION_FV_RESERVE ion_pq_pkg.sv ion_pq_reader_pkg.sv ion_fifo.sv ion_ram_1r1w.sv ion_pq_reader_release.sv ion_pq_reader_release_fv.sv --top ion_pq_reader_release_fv
progress: read_slang -D SYNTHESIS -D ION_FV_IDLE_START -D ION_FV_PROGRESS ion_pq_pkg.sv ion_pq_reader_pkg.sv ion_fifo.sv ion_ram_1r1w.sv ion_pq_reader_release.sv ion_pq_reader_release_fv.sv --top ion_pq_reader_release_fv
reach: read_slang -D SYNTHESIS -D ION_FV_IDLE_START -D ION_FV_REACH ion_pq_pkg.sv ion_pq_reader_pkg.sv ion_fifo.sv ion_ram_1r1w.sv ion_pq_reader_release.sv ion_pq_reader_release_fv.sv --top ion_pq_reader_release_fv
prep -top ion_pq_reader_release_fv

[files]
../../rtl/ion_pq_pkg.sv
../../rtl/ion_pq_reader_pkg.sv
../../rtl/lib/ion_fifo.sv
../../rtl/lib/ion_ram_1r1w.sv
../../rtl/ion_pq_reader_release.sv
ion_pq_reader_release_fv.sv
