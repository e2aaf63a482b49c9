# Row 24: switcher write data of the absent second datapath in mk_engine
# The line is elaborated only in the one-datapath build, so that is the build
# compared. The engine's children are the same on both sides and are read as
# their port lists only (ports/, written by prove.sh), so that only the
# engine's own logic is compared and the reader does not elaborate the rest.
[gold]
read_slang -D SYNTHESIS -G NumDatapaths=1 -I gold/rtl gold/rtl/mk_pkg.sv gold/rtl/mk_agu_pkg.sv gold/rtl/mk_seq_pkg.sv gold/ports/mk_agu.sv gold/ports/mk_bu.sv gold/ports/mk_crr.sv gold/ports/mk_dma.sv gold/ports/mk_dp_route.sv gold/ports/mk_dp1_route.sv gold/ports/mk_fstep.sv gold/ports/mk_jobq.sv gold/ports/mk_mulmod.sv gold/ports/mk_seq.sv gold/ports/mk_spm.sv gold/ports/mk_store_select.sv gold/ports/mk_swr.sv gold/ports/mk_twg.sv gold/rtl/mk_engine.sv --top mk_engine

[gate]
read_slang -D SYNTHESIS -G NumDatapaths=1 -I gate/rtl gate/rtl/mk_pkg.sv gate/rtl/mk_agu_pkg.sv gate/rtl/mk_seq_pkg.sv gate/ports/mk_agu.sv gate/ports/mk_bu.sv gate/ports/mk_crr.sv gate/ports/mk_dma.sv gate/ports/mk_dp_route.sv gate/ports/mk_dp1_route.sv gate/ports/mk_fstep.sv gate/ports/mk_jobq.sv gate/ports/mk_mulmod.sv gate/ports/mk_seq.sv gate/ports/mk_spm.sv gate/ports/mk_store_select.sv gate/ports/mk_swr.sv gate/ports/mk_twg.sv gate/rtl/mk_engine.sv --top mk_engine

[script]
hierarchy -top mk_engine
prep -top mk_engine

# The engine's own logic is wiring and constants. The mutated wire is read by
# nothing, so it is not matched, and the proof compares what it could reach:
# the engine's ports, its children's inputs and the other wires. One
# partition per bit would be tens of thousands of runs, so all are grouped
# into one.
[match *]
gold-nomatch swr_wr_data

[collect *]
group *

[strategy sat]
use sat
depth 5
