# ============================================================================
# trv_gls_partial.awk : stitched netlist without the named unit modules
# ============================================================================

# drop holds the unit modules to leave out, separated by spaces. A receive
# unit left out is instantiated from its RTL with its port number.
BEGIN {
  count = split(drop, names, " ")
  for (i = 1; i <= count; i++) {
    dropped[names[i]] = 1
  }
}

/^module / {
  name = $2
  sub(/\(.*/, "", name)
  skip = (name in dropped)
}

!skip {
  if (match($0, /^  trv_tlrx_port[0-9]+ /) && (substr($0, 3, RLENGTH - 3) in dropped)) {
    port = substr($0, 16, RLENGTH - 16)
    $0 = "  trv_tlrx #(.PORT_ID(" port ")) " substr($0, RLENGTH + 1)
  }
  print
}

/^endmodule/ {
  skip = 0
}
