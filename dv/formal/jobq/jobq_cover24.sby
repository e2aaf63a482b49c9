# Reachability within 24 cycles: a second completion of every queue, a second record of queue 3
# written while it is aborted, a retired job and completions after a descriptor and a record error
[options]
mode cover
depth 24
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D FV_JOBQ_BOUNDED -D MK_NO_ASSERT -I rtl rtl/mk_pkg.sv rtl/mk_fifo.sv rtl/mk_jobq_queue.sv rtl/mk_jobq.sv fv_mk_jobq.sv --top fv_mk_jobq
prep -top fv_mk_jobq
flatten
opt -full
opt_clean

[files]
rtl/mk_pkg.sv ../../../rtl/mk_pkg.sv
rtl/mk_assert.svh ../../../rtl/mk_assert.svh
rtl/mk_fifo.sv ../../../rtl/mk_fifo.sv
rtl/mk_jobq_queue.sv ../../../rtl/mk_jobq_queue.sv
rtl/mk_jobq.sv ../../../rtl/mk_jobq.sv
fv_mk_jobq.sv
