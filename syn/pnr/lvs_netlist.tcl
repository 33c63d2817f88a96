# =============================================================================
# lvs_netlist.tcl : routed netlist of a unit for the kit's LVS
# =============================================================================

read_db $::env(RESULTS_DIR)/6_final.odb

# Filler instances are written too, because the decap cells among them hold
# transistors that the layout extraction finds
set netlist $::env(RESULTS_DIR)/6_lvs.cdl
write_cdl -include_fillers -masters $::env(CDL_FILE) $netlist

# Cell and macro netlists
set out [open $netlist a]
foreach master $::env(CDL_FILE) {
  set in [open $master]
  fcopy $in $out
  close $in
}
close $out
