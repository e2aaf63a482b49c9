# The sequencer before its store phase became mk_seq_store, against the sequencer with it
[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mk_pkg.sv gold/rtl/mk_seq_check.sv gold/rtl/mk_seq_xform.sv gold/rtl/mk_seq_pass.sv gold/rtl/mk_seq.sv --top mk_seq

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mk_pkg.sv gate/rtl/mk_seq_check.sv gate/rtl/mk_seq_xform.sv gate/rtl/mk_seq_pass.sv gate/rtl/mk_seq_store.sv gate/rtl/mk_seq.sv --top mk_seq

[script]
prep -top mk_seq
# The digit-width table becomes a ROM; map it to logic so that sat can take it
memory_map
opt_clean

# The reader flattens the sequencer, so the store's registers and its own
# nets keep their names under the instance on the gate side
[match *]
# The transform control's quiet flag now leaves out the issue term, which is
# zero wherever it is used. Its nets other than registers, and the nets that
# carry its issue, are not cuts, so the proof sees that issue is zero once
# every pass is issued.
gold-nomatch /u_xform\.(?!.*_q$).*/
gold-nomatch comp_issue
gold-nomatch /u_pass\.(?!.*_q$).*/
gold-match /(store_[a-z_]+_q)/ u_store.\1
gold-match /(store_(has_job|skip|is_int|reads_idle|pass_end))/ u_store.\1

[strategy sat]
use sat
depth 5
