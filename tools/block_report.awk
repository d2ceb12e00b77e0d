# =============================================================================
# block_report.awk : paths between units from the gatesyn block timing log
# =============================================================================

# Reads the instance list (name and module a line), then the log of
# block_timing.tcl, and writes two kinds of line. The destination of a path
# is the instance of its endpoint.
#
#   pair FROM TO WORST FAILING START END
#     for each source instance of the endpoints listed in an "into" section:
#     the worst slack, the number of endpoints below zero, and the worst
#     path's start and end points
#   path FROM TO SLACK CELLS_FROM CELLS_VIA VIA CELLS_TOP CELLS_TO FANOUT START END
#     for each full path of a "paths into" section: the logic cells in the
#     source, in other instances (named in VIA, or "-"), in the top and in
#     the destination, and the largest fan-out on the path. A launching
#     register or macro is not counted as logic.

function owner(pin,    levels, count, prefix) {
  count = split(pin, levels, ".")
  if (count > 1 && (levels[1] in instance)) return levels[1]
  prefix = levels[1] "." levels[2]
  if (count > 2 && (prefix in instance)) return prefix
  return "top"
}

function finish_path(    via, names, name) {
  if (slack == "") return
  via = 0
  names = ""
  for (name in cells) {
    if (name != from && name != to && name != "top") {
      via += cells[name]
      names = names (names == "" ? "" : ",") name
    }
  }
  printf "path %s %s %s %d %d %s %d %d %d %s %s\n", from, to, slack, cells[from], via, \
         (names == "" ? "-" : names), cells["top"], cells[to], fanout, start, end
  slack = ""
}

function finish_pairs(    key, parts) {
  for (key in worst) {
    split(key, parts, SUBSEP)
    printf "pair %s %s %s %d %s %s\n", parts[1], parts[2], worst[key], failing[key], \
           worst_start[key], worst_end[key]
  }
  delete worst
  delete failing
  delete worst_start
  delete worst_end
}

FNR == NR {
  instance[$1] = $2
  next
}

/^==== / {
  finish_path()
  if (mode == "into") finish_pairs()
  mode = ""
  if ($2 == "into") {
    mode = "into"
  } else if ($2 == "paths" && $3 == "into") {
    mode = "paths"
  }
  next
}

mode == "into" && /^Endpoint .*, from / {
  end = $2
  sub(/,$/, "", end)
  value = $4
  sub(/,$/, "", value)
  start = $NF
  key = owner(start) SUBSEP owner(end)
  if (!(key in worst) || value + 0 < worst[key] + 0) {
    worst[key] = value
    worst_start[key] = start
    worst_end[key] = end
  }
  if (value + 0 < 0) failing[key]++
  next
}

mode != "paths" {
  next
}

/^Endpoint / {
  finish_path()
  end = $2
  sub(/,$/, "", end)
  slack = $NF
  to = owner(end)
  start = ""
  from = ""
  fanout = 0
  delete cells
  next
}

/^Startpoint / {
  start = $2
  sub(/,$/, "", start)
  from = owner(start)
  skip = (start ~ /\//)
  next
}

/ \(port\) / && $4 + 0 > fanout {
  fanout = $4 + 0
  next
}

/ -> / && start != "" {
  if ($4 + 0 > fanout) fanout = $4 + 0
  if (skip) {
    skip = 0
    next
  }
  for (field = 1; field <= NF; field++) {
    if ($field == "->") {
      pin = $(field - 1)
      sub(/\/[^\/]*$/, "", pin)
      cells[owner(pin)]++
      break
    }
  }
}

END {
  finish_path()
  if (mode == "into") finish_pairs()
}
