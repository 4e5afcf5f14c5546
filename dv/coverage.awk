# =============================================================================
# coverage.awk : line, branch and cover-point figures from coverage.dat
# =============================================================================

# Records look like  C '<fields>' <count>, with each field as \001 key \002
# value. Instances of one module are merged, so a point counts as hit when any
# instance hit it. A record of any other shape or type fails the report.

BEGIN {
  errors = 0
  printf "" > missed_file
  close(missed_file)

  # Cover points listed as known issues, one "cover: <name>" line each
  while (known_file != "" && (getline text < known_file) > 0) {
    if (text ~ /^cover: /) {
      sub(/^cover: */, "", text)
      known[text] = 1
    }
  }
  close(known_file)
}

/^# SystemC::Coverage-3$/ { next }

!/^C '.*' [0-9]+$/ {
  unparsed("not a coverage record")
  next
}

{
  delete field
  body = $0
  sub(/^C '/, "", body)
  count = body
  sub(/^.*' /, "", count)
  count += 0
  sub(/' [0-9]+$/, "", body)
  parts = split(body, pair, "\001")
  for (i = 2; i <= parts; i++) {
    if (split(pair[i], kv, "\002") != 2) {
      unparsed("field without a value")
      next
    }
    field[kv[1]] = kv[2]
  }
  type = field["t"]
  file = field["f"]
  if (pair[1] != "" || file == "" || field["l"] == "") {
    unparsed("no file or line")
    next
  }

  # Line and branch points, counted for the shipped RTL only
  if (type == "line" || type == "branch") {
    if (file !~ /^rtl\/[^\/]+\.sv$/) next
    key = type SUBSEP file SUBSEP field["l"] SUBSEP field["n"] SUBSEP field["o"]
    if (!(key in hits)) {
      hits[key] = 0
      unit = unit_of(file)
      total[type, unit]++
      total[type, "all"]++
      where[key] = file ":" field["l"] " " field["o"]
    }
    hits[key] += count
    next
  }

  # Cover properties, named by module and label
  if (type == "user") {
    module = field["page"]
    sub(/^v_user\//, "", module)
    sub(/__.*$/, "", module)
    name = field["o"] != "" ? field["o"] : "line " field["l"]
    points[module "." name] += count
    next
  }

  # Cover group bins, named by group, point and bin
  if (type == "covergroup" && field["h"] != "") {
    name = field["h"]
    sub(/^__vlAnonCG_/, "", name)
    points[name] += count
    next
  }

  unparsed("unknown point type '" type "'")
}

function unparsed(why) {
  printf "coverage: unparsed record at line %d of %s, %s\n", FNR, FILENAME, why
  errors++
}

function unit_of(file,    name) {
  name = file
  sub(/^rtl\//, "", name)
  if (name ~ /^lx_axi_port/) return "axi_port"
  if (name ~ /^lx_sched/) return "sched"
  if (name ~ /^lx_bank/) return "bank"
  if (name ~ /^lx_phyif/) return "phyif"
  if (name ~ /^lx_refresh/) return "refresh"
  if (name ~ /^lx_optab/) return "optab"
  if (name ~ /^lx_fsc/) return "fsc"
  if (name ~ /^lx_dmc/) return "top"
  return "common"
}

END {
  for (key in hits) {
    if (hits[key] == 0) {
      split(key, k, SUBSEP)
      missed[k[1], unit_of(k[2])]++
      missed[k[1], "all"]++
      print "uncovered " k[1] " " where[key] | ("sort -V > " missed_file)
    }
  }

  close("sort -V > " missed_file)

  # Unit figures
  printf "%-10s %8s %8s %8s %8s\n", "unit", "lines", "line %", "branches", "branch %"
  n = split("axi_port sched bank phyif refresh optab fsc top common all", order, " ")
  for (i = 1; i <= n; i++) print_unit(order[i])

  line_pct = percent("line", "all")
  branch_pct = percent("branch", "all")
  if (total["line", "all"] == 0 || total["branch", "all"] == 0) {
    print "coverage: no line or branch points of the shipped RTL"
    errors++
  }
  if (line_pct < line_min) {
    printf "coverage: lines %.1f %% below %d %%\n", line_pct, line_min
    errors++
  }
  if (branch_pct < branch_min) {
    printf "coverage: branches %.1f %% below %d %%\n", branch_pct, branch_min
    errors++
  }

  # Cover points
  n = 0
  zero = 0
  fflush()
  listed = 0
  for (name in points) {
    note = ""
    if (name in known) note = points[name] == 0 ? "  known issue" : "  hit, but listed as a known issue"
    printf "cover %-64s %d%s\n", name, points[name], note | "sort"
    n++
    if (points[name] == 0) zero++
    if (name in known) {
      if (points[name] == 0) listed++
      else errors++
    }
  }
  close("sort")
  for (name in known) {
    if (!(name in points)) {
      printf "coverage: known issue names no cover point: %s\n", name
      errors++
    }
  }
  if (n == 0) {
    print "coverage: no cover points in the data"
    errors++
  }
  printf "cover points: %d, %d hit, %d never hit, %d of them known issues\n", n, n - zero, zero, listed
  if (zero > listed) errors++

  exit errors > 0
}

function percent(type, unit) {
  if (total[type, unit] == 0) return 100
  return 100 * (total[type, unit] - missed[type, unit]) / total[type, unit]
}

function print_unit(u) {
  if (total["line", u] + total["branch", u] == 0) return
  printf "%-10s %8d %7.1f%% %8d %7.1f%%\n", u, total["line", u], percent("line", u),
    total["branch", u], percent("branch", u)
}
