# ============================================================================
# elab.tcl : Elaboration checks for latches, loops and drivers
# ============================================================================

set filelist $::env(ELAB_FILELIST)
set top      $::env(ELAB_TOP)
set netlist  $::env(ELAB_NETLIST)

yosys read_slang --best-effort-hierarchy -f $filelist --top $top
yosys hierarchy -check -top $top
yosys proc

# The clock gate latch is the only intended one
yosys select -assert-none t:\$dlatch t:\$adlatch %u t:\$dlatchsr %u wjr_clk_gate wjr_clk_gate\$* %u %d

yosys flatten
yosys check -assert

# The frontend ties an undriven variable to x through a buffer
yosys write_rtlil $netlist
set handle [open $netlist r]
set text   [read $handle]
close $handle
set undriven [regexp -all -inline {cell \$buf (\S+)\n\s+parameter \\WIDTH [0-9]+\n\s+connect \\A [0-9]+'[01xz]*x} $text]
if {[llength $undriven] > 0} {
  foreach {match cell} $undriven {
    yosys log "Undriven: $cell"
  }
  error "undriven signals found"
}
