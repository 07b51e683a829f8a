# ============================================================================
# unit_cells.tcl : Hierarchical cell statistics of one build
# ============================================================================

set top     $::env(WJR_TOP)
set files   $::env(WJR_FILES)
set defines $::env(WJR_DEFINES)
set libs    $::env(WJR_LIBS)
set report  $::env(WJR_REPORT)

# Standard cells and macros as blackboxes
yosys read_liberty -overwrite -setattr liberty_cell -lib {*}$libs

yosys read_slang -D SYNTHESIS -D WJR_ASAP7 {*}$defines --keep-hierarchy --compat=vcs \
  --ignore-assertions --top $top --blackboxed-module fakeregfile_128x64 {*}$files
yosys setattr -unset init

# Generic gates, every module kept
yosys synth -top $top
yosys tee -q -o $report stat -json
