# ============================================================================
# elab.tcl : whole-design structural checks in Yosys
# ============================================================================

yosys -import

set rtl_files {}
set fp [open "rtl/trv_top.f" r]
foreach line [split [read $fp] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "+incdir*" $line]} { continue }
  lappend rtl_files [string map {"${TRV_RTL}" "rtl"} $line]
}
close $fp

# Read and flatten
read_slang -I rtl --top trv_top {*}$rtl_files
hierarchy -check -top trv_top
yosys proc
flatten
opt_clean

# Latches
select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr}

# Loops, undriven and multiply driven nets
check -assert -allow-tbuf

puts "elab: no latch, loop, undriven or multiply driven net"
