# ============================================================================
# insertion.tcl : clock insertion delay of a laid-out run
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 4_cts.odb 4_cts.sdc
estimate_parasitics -placement

# Rising-edge latency from clk to the register and macro clock pins
set report [open $::env(TRV_INSERTION_REPORT) w]
foreach scene {WC BC} {
  sta::redirect_string_begin
  report_clock_latency -clocks clk -scenes $scene -digits 2
  set text [sta::redirect_string_end]
  if { ![regexp {rise -> rise.*?\n\s*([-0-9.]+)\s+([-0-9.]+) latency} $text -> early late] } {
    puts $report "error $scene no latency line"
    close $report
    error "insertion: no rising-edge latency at $scene"
  }
  puts $report "$::env(TRV_RUN) $scene $early $late"
}
close $report
