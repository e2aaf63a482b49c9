# Row 46: reset value of the chunk engine's store-pass flag in mk_seq_chunk, compared in the chunk engine alone
[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mk_pkg.sv gold/rtl/mk_seq_chunk.sv --top mk_seq_chunk

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mk_pkg.sv gate/rtl/mk_seq_chunk.sv --top mk_seq_chunk

[script]
prep -top mk_seq_chunk
opt_clean

[strategy sat]
use sat
depth 5
