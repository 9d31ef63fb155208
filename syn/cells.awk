# =============================================================================
# cells.awk : cells per unit from the flow's synthesis statistics
# =============================================================================

# The hierarchy section lists each module's own cells, so a unit is the sum
# of the modules below its instance
/=== design hierarchy ===/ { on = 1 }
on && / wires$/ { on = 0 }
on && $3 == "rfl_rdc" { top = $1 }
on && $3 ~ /\$rfl_rdc\.u_/ {
  path = $3
  sub(/.*\$rfl_rdc\./, "", path)
  split(path, part, ".")
  cells[part[1]] += $1
  total += $1
}
$3 ~ /^fake/ && $1 ~ /^[0-9]+$/ { macros[$3] = $1 }
END {
  printf "cells per unit, macros not counted\n"
  for (unit in cells) printf "  %-20s %8d\n", unit, cells[unit] | "sort"
  close("sort")
  printf "  %-20s %8d\n  %-20s %8d\nmacros\n", "top level", top - total, "total", top
  for (macro in macros) printf "  %-20s %8d\n", macro, macros[macro] | "sort"
}
