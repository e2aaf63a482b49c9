# Induction proof of the mk_jobq completion checks, four queues, rings of up to 4 entries, k = 1
[options]
mode prove
depth 1
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D MK_NO_ASSERT -I rtl rtl/mk_pkg.sv rtl/mk_fifo.sv rtl/mk_jobq_queue.sv rtl/mk_jobq.sv fv_mk_jobq.sv --top fv_mk_jobq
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
