# ============================================================================
# macro_cells.tcl : parent instances bound to their macro runs
# ============================================================================

# Every instance of a macro module is given the macro of the run whose row
# names that module with the parameters that the instance gets, named
# <run>_macro. An instance that no run matches, or a run that no instance
# matches, stops synthesis.

set table [open $::env(TRV_ROOT)/syn/pnr_runs.txt]
set rows [dict create]
while { [gets $table line] >= 0 } {
  if { [regexp {^\s*(#|$)} $line] } {
    continue
  }
  dict set rows [lindex $line 0] [lrange $line 1 2]
}
close $table

# Instances of each macro run, marked before their parameters go
set uncovered [dict create]
foreach run $::env(TRV_RUN_MACROS) {
  if { ![dict exists $rows $run] } {
    error "macro run $run is not in the run table"
  }
  lassign [dict get $rows $run] module parameters
  set pattern "t:$module"
  if { $parameters ne "-" } {
    foreach setting [split $parameters ,] {
      lassign [split $setting =] name value
      append pattern " r:$name=$value %i"
    }
  }
  puts "Macro $run: $pattern"
  select -assert-min 1 {*}$pattern
  select -assert-none {*}$pattern a:trv_macro_run %i
  setattr -set trv_macro_run "\"$run\"" {*}$pattern
  dict lappend uncovered $module "$pattern %d"
}

# Instances left without a run
dict for {module differences} $uncovered {
  select -assert-none t:$module {*}[join $differences]
}

# The macro has no parameters, so those of the instance go
foreach run $::env(TRV_RUN_MACROS) {
  set cells "a:trv_macro_run=$run"
  set dump [tee -q -s result.string dump $cells]
  set names {}
  foreach {line name} [regexp -all -inline -line {^\s+parameter \\(\S+)} $dump] {
    lappend names $name
  }
  foreach name [lsort -unique $names] {
    setparam -unset $name $cells
  }
  chtype -set ${run}_macro $cells
  setattr -unset trv_macro_run $cells
}
