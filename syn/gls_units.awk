# =============================================================================
# gls_units.awk : netlist modules of the listed units
# =============================================================================

# Module names in the hierarchical netlist read \<module>$rfl_rdc.<path>. The
# first pass finds the path of each unit, the second prints every module at
# or below one of those paths.
BEGIN {
  count = split(units, list, " ")
  for (i = 1; i <= count; i++) wanted[list[i]] = 1
}

FNR == NR {
  if ($1 == "module") {
    split(substr($2, 2), part, "$")
    if (part[1] in wanted) {
      keep[part[2]] = 1
      found[part[1]] = 1
    }
  }
  next
}

FNR == 1 {
  for (unit in wanted) {
    if (!(unit in found)) {
      print "gls_units.awk: no module " unit " in the netlist" > "/dev/stderr"
      exit 1
    }
  }
}

$1 == "module" {
  split(substr($2, 2), part, "$")
  printing = 0
  for (path in keep) if (part[2] == path || index(part[2], path ".") == 1) printing = 1
}

printing { print }

$1 == "endmodule" { printing = 0 }
