# mk_agu with its load and twiddle request units, before and after the named widths and package types
[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mk_pkg.sv gold/rtl/mk_agu_pkg.sv gold/rtl/mk_agu_twreq.sv gold/rtl/mk_agu_load.sv gold/rtl/mk_agu.sv --top mk_agu

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mk_pkg.sv gate/rtl/mk_agu_pkg.sv gate/rtl/mk_agu_twreq.sv gate/rtl/mk_agu_load.sv gate/rtl/mk_agu.sv --top mk_agu

[script]
prep -top mk_agu

[strategy sat]
use sat
depth 5
