# Row 23: second point word of the integer unpacker in mk_dma_unpack
# The mutated select reaches past the top of its vector, which the reader
# reports as an error unless told otherwise.
[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mk_pkg.sv gold/rtl/mk_dma_unpack.sv --top mk_dma_unpack -Wno-error=range-oob

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mk_pkg.sv gate/rtl/mk_dma_unpack.sv --top mk_dma_unpack -Wno-error=range-oob

# The reader turns the placement of the two words by bank parity (ld_index_o
# and ld_data_o, assigned through an index each) into muxes that feed back on
# themselves, one loop per bit, and listing those loops took longer than the
# whole proof. That placement reads only s2_word_q and s2_pair_q and is the
# same text on both sides, so we take out its loop (scc finds just this one)
# and compare the registers. The changed line is in the cone of s2_word_q.
[script]
hierarchy -top mk_dma_unpack
proc
scc -select
delete %
select -clear
delete -port w:ld_index_o w:ld_data_o
opt_clean
opt -fast

[match *]
gold-match /.*_q/

[strategy sat]
use sat
depth 5
