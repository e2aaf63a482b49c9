# The sequencer before its job table became mk_seq_table, against the sequencer with it
# Gold: b558fd1
[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mk_pkg.sv gold/rtl/mk_seq_check.sv gold/rtl/mk_seq_xform.sv gold/rtl/mk_seq_pass.sv gold/rtl/mk_seq_load.sv gold/rtl/mk_seq_store.sv gold/rtl/mk_seq_chunk.sv gold/rtl/mk_seq.sv --top mk_seq

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mk_pkg.sv gate/rtl/mk_seq_pkg.sv gate/rtl/mk_seq_check.sv gate/rtl/mk_seq_xform.sv gate/rtl/mk_seq_pass.sv gate/rtl/mk_seq_load.sv gate/rtl/mk_seq_store.sv gate/rtl/mk_seq_chunk.sv gate/rtl/mk_seq_table.sv gate/rtl/mk_seq.sv --top mk_seq

[script]
prep -top mk_seq
# The digit-width table becomes a ROM; map it to logic so that sat can take it
memory_map
opt_clean

[match *]
# The table's registers keep their names under the instance on the gate side,
# and its scratchpad records became registers named _q. The gate's wires of
# the records' old names, and the store's writes_open under its two names,
# are left out, so that every register is cut on both sides at one net.
gold-match /slot_loaded_(a|b)/ u_table.loaded_\1_q
gate-nomatch /slot_loaded_(a|b)/
gold-nomatch writes_open
gate-nomatch writes_open
gold-match /((slot|status|valid|ecc|head|tail|hazard_a|hazard_b|pass_job)_q)/ u_table.\1
gold-match /((load_a|load_b|compute|store|chunk)_done_q)/ u_table.\1
# The checks' range ends reach the table through a port on the gate side, so
# their nets are named differently on the two sides after flattening. Only
# the registers of the checks are cut points, so that the ends are compared
# from the registers that form them.
gold-nomatch /u_check\.(?!.*_q$).*/

[strategy sat]
use sat
depth 5
