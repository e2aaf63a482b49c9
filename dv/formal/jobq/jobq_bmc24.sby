# Bounded proof of the mk_jobq completion checks, 24 cycles, four queues, rings of up to 4 entries
[options]
mode bmc
depth 24
timeout 1500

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
