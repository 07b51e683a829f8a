# M33: the reset value of stored_r in wjr_snap_read is inverted. stored_r and
# sel_r are left unmatched, so both stay inside the partitions of the read
# data and the reset value can show only through an output.

[gold]
read_slang \
  {gold}/rtl/pkg/wjr_lbist_pkg.sv \
  {gold}/rtl/pkg/wjr_lbist_regs_pkg.sv \
  {gold}/rtl/sig/wjr_sig_pkg.sv \
  {gold}/rtl/sig/wjr_snap_read.sv \
  --top wjr_snap_read
prep -top wjr_snap_read

[gate]
read_slang \
  {gate}/rtl/pkg/wjr_lbist_pkg.sv \
  {gate}/rtl/pkg/wjr_lbist_regs_pkg.sv \
  {gate}/rtl/sig/wjr_sig_pkg.sv \
  {gate}/rtl/sig/wjr_snap_read.sv \
  --top wjr_snap_read
prep -top wjr_snap_read

[match *]
gold-nomatch stored_r
gold-nomatch sel_r

[strategy pdr]
use sby
engine abc pdr
