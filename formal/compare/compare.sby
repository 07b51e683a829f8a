[tasks]
order
cover

[options]
order: mode prove
order: depth 4
cover: mode cover
cover: depth 40

[engines]
order: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -D WJR_MAX_CHAIN_LEN=31 --top wjr_compare_formal wjr_lbist_pkg.sv wjr_stream_pkg.sv wjr_seq_pkg.sv wjr_stream_unpack.sv wjr_seq_part.sv wjr_compare_check.sv wjr_compare_formal.sv
prep -flatten -top wjr_compare_formal

[files]
../../rtl/pkg/wjr_lbist_pkg.sv
../../rtl/stream/wjr_stream_pkg.sv
../../rtl/seq/wjr_seq_pkg.sv
../../rtl/stream/wjr_stream_unpack.sv
../../rtl/seq/wjr_seq_part.sv
wjr_compare_check.sv
wjr_compare_formal.sv
