# mk_jobq with its queues, before and after the named widths and package types
[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mk_pkg.sv gold/rtl/mk_fifo.sv gold/rtl/mk_jobq_queue.sv gold/rtl/mk_jobq.sv --top mk_jobq

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mk_pkg.sv gate/rtl/mk_fifo.sv gate/rtl/mk_jobq_queue.sv gate/rtl/mk_jobq.sv --top mk_jobq

[script]
prep -top mk_jobq

[strategy sat]
use sat
depth 5
