# Row 23: second point word of the integer unpacker in mk_dma_unpack
# The mutated select reaches past the top of its vector, which the reader
# reports as an error unless told otherwise.
[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mk_pkg.sv gold/rtl/mk_dma_unpack.sv --top mk_dma_unpack -Wno-error=range-oob

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mk_pkg.sv gate/rtl/mk_dma_unpack.sv --top mk_dma_unpack -Wno-error=range-oob

# The changed line feeds only s2_word_q and s2_bad_q, so the proof is cut to
# that stage. Every other register becomes a free input, which proves the
# stage's next state equal from any state of the registers before it, not
# just the reachable ones. The placement of the two words by bank parity
# (ld_valid_o, ld_index_o and ld_data_o) reads only registers, is the same
# text on both sides, and is taken out as well: the reader turns its indexed
# assignments into muxes that feed back on themselves, one loop per bit, and
# scc finds exactly that loop. The stage's registers are made outputs first,
# because the placement was their only reader.
[script]
hierarchy -top mk_dma_unpack
proc
expose w:s2_word_q w:s2_pair_q
scc -select
delete %
select -clear
delete -port w:ld_valid_o w:ld_index_o w:ld_data_o
opt_clean
select -set stage w:s2_word_q w:s2_bad_q %u %ci1 t:$dff t:$dffe t:$adff t:$aldff %u %u %u %i
select -set others t:$dff t:$dffe t:$adff t:$aldff %u %u %u @stage %d
select -set held @others %co1 @others %d
delete @others
expose -input @held
select -clear
opt_clean
opt -fast

[match *]
gold-match /.*_q/

[strategy sat]
use sat
depth 5
