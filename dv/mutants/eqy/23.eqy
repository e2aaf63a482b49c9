# Row 23: second point word of the integer unpacker in mk_dma_unpack
# The mutated select reaches past the top of its vector, which the reader
# reports as an error unless told otherwise.
[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mk_pkg.sv gold/rtl/mk_dma_unpack.sv --top mk_dma_unpack -Wno-error=range-oob

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mk_pkg.sv gate/rtl/mk_dma_unpack.sv --top mk_dma_unpack -Wno-error=range-oob

[script]
prep -top mk_dma_unpack

[strategy sat]
use sat
depth 5
