# ============================================================================
# trv_gls_split.awk : one file per module of a netlist
# ============================================================================

# dir names the folder of the module files. The module names are printed in
# the order of the netlist.
/^module / {
  name = $2
  sub(/\(.*/, "", name)
  sub(/^\\/, "", name)
  file = dir "/" name ".v"
  print name
}

file != "" {
  print > file
}

/^endmodule/ {
  if (file != "") {
    close(file)
  }
  file = ""
}
