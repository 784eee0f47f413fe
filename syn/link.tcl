# ============================================================================
# link.tcl : block netlist from the unit netlists
# ============================================================================

yosys -import

set results $::env(SYN_RESULTS)
set ports   {0 1 2 3}

proc netlist { run } {
  return $::results/$run/base/1_2_yosys.v
}

# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------

# Each unit is flattened into one module under its own name, so that the
# sub-module names of the four receive unit runs cannot clash.
proc read_unit { run unit } {
  read_verilog [netlist $run]
  flatten $unit
  delete "*\$$unit.*"
  if { $run ne $unit } {
    yosys rename $unit $run
  }
}

foreach port $ports {
  read_unit trv_tlrx_port$port trv_tlrx
}
foreach unit {trv_ord trv_dmaw trv_dmar trv_obreq trv_fc trv_ctn trv_regs} {
  read_unit $unit $unit
}

# ----------------------------------------------------------------------------
# Top
# ----------------------------------------------------------------------------

# The top was synthesized with its units as black boxes, which keep the
# parameters of their instances. OpenSTA reads no parameters, so they are
# removed, and each receive unit is pointed at its own port's netlist.
read_verilog [netlist trv_top]

set text [read [open [netlist trv_top]]]
set unset_args {}
foreach {match name} [regexp -all -inline -line {^\s+\.(\w+)\(\d+'b[01]+\),?$} $text] {
  if { [lsearch -exact $unset_args $name] < 0 } {
    lappend unset_args -unset $name
  }
}
setparam {*}$unset_args trv_top/t:trv_*

foreach port $ports {
  setparam -type trv_tlrx_port$port trv_top/g_port?$port?.u_tlrx
}
select -assert-none trv_top/t:trv_tlrx

write_verilog -noattr block.v
