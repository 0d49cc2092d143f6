# standard cells and macros per module from a hierarchical Yosys stat report, summed over the
# uniquified copies of each module
/^=== / {
  module = $2
  sub(/\$.*/, "", module)
  if (module != "design") {
    instances[module]++
  }
  next
}

module == "design" || module == "" {
  next
}

$1 ~ /^[0-9]+$/ && $NF == "cells" {
  cells[module] += $1
  next
}

$1 ~ /^[0-9]+$/ && $3 ~ /^fakeram/ {
  cells[module] -= $1
  macros[module] += $1
}

END {
  for (name in instances) {
    printf "%-5s %-24s %9d %9d %7d\n", build, name, instances[name], cells[name], macros[name] | "sort -k4,4nr"
    total_cells += cells[name]
    total_macros += macros[name]
  }
  close("sort -k4,4nr")
  printf "%-5s %-24s %9s %9d %7d\n", build, "total", "", total_cells, total_macros
}
