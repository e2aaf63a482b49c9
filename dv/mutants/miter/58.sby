# Row 58: reset value of the unpacker's count of linear returns, mk_dma_unpack from reset
# The load control clears the plan a cycle after it takes a command and starts it only after
# the plan walk, so no start comes before the first clear after reset (dma_unpack_top.v).
# Every register but the count is cut. Both sides read it from one free input and the miter
# compares its next value, so the two sides hold it equal, and the proof holds from every state
# of the cut registers. The run flag and the zero-return flag, which hold the count unread
# until the first start, are closed again through one register each in dma_unpack_top.v.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mk_pkg.sv gold/rtl/mk_dma_unpack.sv --top mk_dma_unpack
proc
cd mk_dma_unpack
select -set rq w:run_q %ci1:+[Q] t:$aldff %i
rename -enumerate -pattern run_d% @rq %ci1:+[D] @rq %d
select -set zq w:zero_return_q %ci1:+[Q] t:$aldff %i
rename -enumerate -pattern zero_d% @zq %ci1:+[D] @zq %d
select -set keep w:linear_returned_q %ci1:+[Q] t:$dff t:$aldff %u %i
select -set others t:$dff t:$aldff %u @keep %d
rename -enumerate -pattern cut_d_% @others %ci1:+[D] @others %d
select -set keep w:linear_returned_q %ci1:+[Q] t:$dff t:$aldff %u %i
select -set others t:$dff t:$aldff %u @keep %d
select -set dnets @others %ci1:+[D] @others %d
select -set qnets @others %co1:+[Q] @others %d
expose @dnets
delete @others
expose -input @qnets
select -clear
cd ..
opt_clean
rename mk_dma_unpack gold_unit
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mk_pkg.sv gate/rtl/mk_dma_unpack.sv --top mk_dma_unpack
proc
cd mk_dma_unpack
select -set rq w:run_q %ci1:+[Q] t:$aldff %i
rename -enumerate -pattern run_d% @rq %ci1:+[D] @rq %d
select -set zq w:zero_return_q %ci1:+[Q] t:$aldff %i
rename -enumerate -pattern zero_d% @zq %ci1:+[D] @zq %d
select -set keep w:linear_returned_q %ci1:+[Q] t:$dff t:$aldff %u %i
select -set others t:$dff t:$aldff %u @keep %d
rename -enumerate -pattern cut_d_% @others %ci1:+[D] @others %d
select -set keep w:linear_returned_q %ci1:+[Q] t:$dff t:$aldff %u %i
select -set others t:$dff t:$aldff %u @keep %d
select -set dnets @others %ci1:+[D] @others %d
select -set qnets @others %co1:+[Q] @others %d
expose @dnets
delete @others
expose -input @qnets
select -clear
cd ..
opt_clean
rename mk_dma_unpack gate_unit
miter -equiv -flatten -make_assert -make_outputs gold_unit gate_unit unit_miter
read_verilog -formal dma_unpack_top.v
prep -top dma_unpack_top
flatten
setundef -undriven -anyseq
opt_clean

[files]
gold
gate
dma_unpack_top.v
