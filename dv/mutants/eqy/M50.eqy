# M50: the size and kind registers of wjr_stream_unpack are reset only when
# reset and clear come together. They are left unmatched along with the two
# packet valid flags, so the proof can use that every read of them waits for
# a valid flag, which reset and clear lower and which rises only as the
# registers are loaded.

[gold]
read_slang \
  {gold}/rtl/pkg/wjr_lbist_pkg.sv \
  {gold}/rtl/stream/wjr_stream_pkg.sv \
  {gold}/rtl/stream/wjr_stream_unpack.sv \
  --top wjr_stream_unpack
prep -top wjr_stream_unpack

[gate]
read_slang \
  {gate}/rtl/pkg/wjr_lbist_pkg.sv \
  {gate}/rtl/stream/wjr_stream_pkg.sv \
  {gate}/rtl/stream/wjr_stream_unpack.sv \
  --top wjr_stream_unpack
prep -top wjr_stream_unpack

[match *]
gold-nomatch packet_expected_r
gold-nomatch follow_cycles_r
gold-nomatch follow_expected_r
gold-nomatch packet_valid_r
gold-nomatch follow_valid_r

[strategy pdr]
use sby
engine abc pdr
