# ============================================================================
# totals.awk : per-unit synthesis table and build totals
# ============================================================================

# Reads the SYNTH lines of syn/sta.tcl with an instance count appended.

BEGIN {
  printf "%-14s %9s %7s %12s %10s %9s %12s %12s\n",
    "unit", "cells", "macros", "area um2", "WNS ps", "failing", "instances", "total cells"
}

$1 == "SYNTH" && NF == 17 {
  unit = $2; cells = $4; macros = $6; area = $8; wns = $12; failing = $15; count = $17
  printf "%-14s %9d %7d %12.1f %10.1f %9d %12d %12d\n",
    unit, cells, macros, area, wns, failing, count, cells * count
  total_cells += cells * count
  total_macros += macros * count
  total_area += area * count
  next
}

{
  print "unparsed: " $0
  bad = 1
}

END {
  printf "%-14s %9s %7d %12.1f %10s %9s %12s %12d\n",
    "total", "", total_macros, total_area, "", "", "", total_cells
  if (bad) exit 1
}
