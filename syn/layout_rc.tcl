# ============================================================================
# layout_rc.tcl : wire parasitics and analysis type of every layout step
# ============================================================================
#
# The flow sources this file after it reads the constraints of a step, in
# place of the platform's parasitics file. The constraints that the flow
# writes after synthesis lose the analysis type, which decides that setup
# takes the -max and hold the -min port clock latencies of
# syn/constraint.sdc, so it is set here again.

source $::env(PLATFORM_DIR)/setRC.tcl
set_operating_conditions -analysis_type single
