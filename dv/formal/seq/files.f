-f dv/formal/seq/rtl.f
dv/formal/seq/fv_mk_seq.sv
dv/formal/seq/fv_seq_chunk_rules.sv
dv/formal/seq/fv_mk_seq_chunk.sv
dv/formal/seq/tb_fv_seq.sv
