# =============================================================================
# join_netlist.awk : block netlist from the top and its unit netlists
# =============================================================================

# Reads the netlist of the top, in which the units are instances, and
# writes it with the netlist of each unit module appended once, from the
# path netlists with % standing for the module. Parameters are taken off
# the unit instances, because the unit netlists declare none and timers
# refuse them. Each unit instance goes to the file named by instances, as
# its name and module.

/^  [A-Za-z_][A-Za-z0-9_$]* #\(/ {
  module = $1
  sub(/ #\(.*\) /, " ")
  name = $2
  sub(/^\\/, "", name)
  print name, module > instances
  if (!(module in seen)) {
    seen[module] = 1
    modules[++count] = module
  }
}

{
  print
}

END {
  for (index_ = 1; index_ <= count; index_++) {
    file = netlists
    gsub(/%/, modules[index_], file)
    lines = 0
    while ((status = (getline line < file)) > 0) {
      print line
      lines++
    }
    close(file)
    if (status < 0 || lines == 0) {
      printf "join_netlist: no netlist %s\n", file > "/dev/stderr"
      exit 1
    }
  }
}
