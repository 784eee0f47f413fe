# ============================================================================
# area.tcl : generic cell counts of one unit, per module
# ============================================================================

yosys -import

set unit $::env(TRV_UNIT)
set out  $::env(AREA_OUT)

set rtl_files {}
set fp [open "rtl/trv_top.f" r]
foreach line [split [read $fp] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "+incdir*" $line]} { continue }
  lappend rtl_files [string map {"${TRV_RTL}" "rtl"} $line]
}
close $fp

# Macros as black boxes, hierarchy kept
read_liberty -lib $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib
read_slang -DTRV_ASAP7_MACROS -I rtl --top $unit --keep-hierarchy {*}$rtl_files
hierarchy -check -top $unit

# Generic gates without technology mapping
synth -top $unit
tee -q -o $out stat
