# M31: the header partition decode of wjr_stream_ingress runs one partition
# past the end. Every register keeps its name, so the default match cuts
# the design at them and each bit of part_onehot is proved on its own.

[gold]
read_slang \
  {gold}/rtl/pkg/wjr_lbist_pkg.sv \
  {gold}/rtl/stream/wjr_stream_pkg.sv \
  {gold}/rtl/stream/wjr_stream_ingress.sv \
  --top wjr_stream_ingress
prep -top wjr_stream_ingress

[gate]
read_slang \
  {gate}/rtl/pkg/wjr_lbist_pkg.sv \
  {gate}/rtl/stream/wjr_stream_pkg.sv \
  {gate}/rtl/stream/wjr_stream_ingress.sv \
  --top wjr_stream_ingress
prep -top wjr_stream_ingress

[strategy pdr]
use sby
engine abc pdr
