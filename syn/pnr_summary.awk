# Summary and verdict of one layout
# Variables: size, params, synth_seconds, seconds. Files: check log, router DRC report, the
# routing step's metrics, timing logs of the slow (WC) and fast (BC) corners,
# in that order.

function fail(reason) {
  failures = failures "\n  " reason
}

function slack(label, value, present) {
  if (!present) {
    fail(label " missing from the timing log")
    return "missing"
  }
  if (value + 0 < 0) {
    fail(label " negative")
  }
  return sprintf("%+.1f ps", value)
}

# Tell the files apart by their place on the command line. An empty DRC
# report gives no line at all, so counting files would go wrong.
{
  for (part = 1; part < ARGC && ARGV[part] != FILENAME; part++) {
  }
}

# Routing check
part == 1 && /^check: cells / {
  split($0, words, /[ ,]+/)
  cells = words[3]
  macros = words[5]
  have["cells"] = 1
}
part == 1 && /^check: hold buffers / {
  hold_buffers = $4
  have["hold_buffers"] = 1
}
part == 1 && /^check: area / {
  cell_area = $3
  macro_area = $7
  have["area"] = 1
}
part == 1 && /^check: core / {
  core = $3
  utilization = $6
  have["core"] = 1
}
part == 1 && /^check: unrouted nets / {
  unrouted = $4
  have["unrouted"] = 1
}
part == 1 && /^check: fully routed / {
  routed = $4
  have["routed"] = 1
}

# Router DRC report, one block per violation
part == 2 && /^[[:space:]]*violation type:/ {
  drc++
}
part == 2 && NF {
  drc_lines++
}

# Violations that the router counted after its last pass
part == 3 && /"detailedroute__route__drc_errors"[[:space:]]*:/ {
  gsub(/[^0-9]/, "", $2)
  drc_metric = $2
  have["drc_metric"] = 1
}

# Timing per corner
part >= 4 {
  corner = (part == 4) ? "WC" : "BC"
}
part >= 4 && /^worst slack max / {
  value[corner, "setup"] = $4
  seen[corner, "setup"] = 1
}
part >= 4 && /^tns max / {
  value[corner, "setup_total"] = $3
  seen[corner, "setup_total"] = 1
}
part >= 4 && /^ports: / {
  label = $0
  sub(/^ports: /, "", label)
  sub(/ [^ ]+$/, "", label)
  ports[corner] = ports[corner] sprintf("%s%s %s", ports[corner] == "" ? "" : ", ", label, $NF)
}
part >= 4 && /^port clock latency: / {
  label = $0
  sub(/^port clock latency: /, "", label)
  latency[corner] = label " ps"
}
part >= 4 && /^path: ldo / {
  label = $0
  sub(/^path: ldo /, "", label)
  ldo_paths[corner] = ldo_paths[corner] sprintf("\n    %s", label)
  ldo_count[corner]++
}
part >= 4 && /^worst slack min / {
  value[corner, "hold"] = $4
  seen[corner, "hold"] = 1
}
part >= 4 && /^tns min / {
  value[corner, "hold_total"] = $3
  seen[corner, "hold_total"] = 1
}

END {
  split(params, p, " ")
  printf "pnr: %s (NUM_CORES %s, NUM_SITES %s, NUM_BINS %s)\n", size, p[1], p[2], p[3]
  printf "  run time        synthesis %d s, layout %d s\n", synth_seconds, seconds
  if (ARGC != 6) {
    fail("expected 5 input files, given " ARGC - 1)
  }
  for (key in have) {
    found[key] = 1
  }
  split("cells hold_buffers area core unrouted routed drc_metric", keys, " ")
  for (i = 1; i in keys; i++) {
    if (!(keys[i] in found)) {
      fail("no " keys[i] " figure in the reports")
    }
  }
  printf "  cells           %s standard cells and %s macros\n", cells, macros
  printf "  hold buffers    %s\n", hold_buffers
  printf "  area            %s um2 in cells, %s um2 in macros\n", cell_area, macro_area
  printf "  utilization     %s of a %s um2 core\n", utilization, core
  printf "  unrouted nets   %s\n", unrouted
  printf "  router DRC      %d violations in the report, %s counted by the router\n", drc, drc_metric
  if (unrouted != "0") {
    fail("unrouted nets")
  }
  if (routed != "1") {
    fail("the router's own check finds the design not fully routed")
  }
  if (drc != 0 || drc_metric != "0") {
    fail("router DRC violations")
  }
  if (drc_lines && !drc) {
    fail("the router DRC report has lines but no violation could be read from them")
  }
  for (c = 1; c <= 2; c++) {
    name = (c == 1) ? "WC" : "BC"
    setup = slack(name " setup slack", value[name, "setup"], seen[name, "setup"])
    hold = slack(name " hold slack", value[name, "hold"], seen[name, "hold"])
    if (!seen[name, "setup_total"] || !seen[name, "hold_total"]) {
      fail(name " total slack missing from the timing log")
    }
    printf "  %s setup        worst %s, total %s ps\n", name, setup, value[name, "setup_total"]
    printf "  %s hold         worst %s, total %s ps\n", name, hold, value[name, "hold_total"]
    printf "  %s ports        %s\n", name, ports[name] == "" ? "missing" : ports[name] " ps"
    printf "  %s port clock   %s\n", name, latency[name] == "" ? "missing" : latency[name]
    if (latency[name] == "") {
      fail(name " port clock latency missing from the timing log")
    }
    if (ports[name] == "") {
      fail(name " port slack missing from the timing log")
    }
    printf "  %s LDO paths%s\n", name, ldo_count[name] == 6 ? ldo_paths[name] : " missing"
    if (ldo_count[name] != 6) {
      fail(name " LDO paths missing from the timing log")
    }
  }
  if (failures != "") {
    printf "pnr: %s FAILED:%s\n", size, failures
    exit 1
  }
  printf "pnr: %s passed\n", size
}
