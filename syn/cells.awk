# =============================================================================
# cells.awk : cells per unit against the area budget
# =============================================================================

# The hierarchy section lists each module's own cells, so a unit is the sum
# of the modules below its instance. Macros are counted there as cells, so
# each module's macros, listed in its own section, are taken off.
BEGIN {
  # Area budgets of the Interface Datasheet, section 9. The four largest are
  # the exact counts of the first complete synthesis, the rest its rounded
  # figures.
  budget["u_frontend"]  = 16184
  budget["u_timing"]    = 64406
  budget["u_equalizer"] = 75287
  budget["u_sova"]      = 343925
  budget["u_framer"]    = 4300
  budget["u_outbuf"]    = 8000
  budget["u_regs"]      = 11500
  budget["u_sequencer"] = 5700
  budget_total          = 530646
  margin                = 0.10
}

/^=== .* ===$/ { module = $2 }
/=== design hierarchy ===/ { on = 1; summary = 1 }
on && / wires$/ { on = 0 }
!summary && $3 ~ /^fake/ && $1 ~ /^[0-9]+$/ {
  own_macros[module] += $1
  macros[$3] += $1
  macro_total += $1
}
on && $3 == "rfl_rdc" { top = $1 - macro_total }
on && $3 ~ /\$rfl_rdc\.u_/ {
  path = $3
  sub(/.*\$rfl_rdc\./, "", path)
  split(path, part, ".")
  cells[part[1]] += $1 - own_macros[$3]
  total += $1 - own_macros[$3]
}

function row(name, count, limit) {
  if (limit == "") return sprintf("  %-20s %8d", name, count)
  return sprintf("  %-20s %8d %8d %+6.1f %%%s", name, count, limit, 100 * (count / limit - 1),
                 count > limit * (1 + margin) ? "  over budget" : "")
}

END {
  printf "cells per unit, macros not counted, against the budget\n"
  printf "  %-20s %8s %8s %8s\n", "unit", "cells", "budget", "growth"
  for (unit in cells) print row(unit, cells[unit], budget[unit]) | "sort"
  close("sort")
  for (unit in budget) if (!(unit in cells)) printf "  %-20s missing from the netlist\n", unit
  print row("top level", top - total, "")
  print row("total", top, budget_total)
  printf "macros\n"
  for (macro in macros) printf "  %-20s %8d\n", macro, macros[macro] | "sort"
}
