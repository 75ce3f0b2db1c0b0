# Line and branch coverage of one build per RTL file, after the exclusions. The points are those
# of the build's own top-level tests, and the unit tests add their hits on the same lines.
# Usage: awk -v build=NAME -f report.awk EXCLUSIONS BUILD.info [UNIT.info]
# Exits 1 when lines or branches are under the target.
BEGIN {
  target = 90
}

FNR == 1 {
  section++
}

# Exclusions name code, never line numbers: a whole file, the lines of a file that match a
# pattern (file:/pattern/), or the lines from one that matches the first pattern through the
# next that matches the second (file:/from/,/to/). The reason follows.
section == 1 {
  if ($0 ~ /^[[:space:]]*(#|$)/) next
  if (!match($0, /^[^[:space:]:]+(:\/([^\/]|\\\/)+\/(,\/([^\/]|\\\/)+\/)?)?[[:space:]]+[^[:space:]]/)) {
    printf "FAILED: exclusion not understood: %s\n", $0
    bad_exclusion = 1
    next
  }
  spec = substr($0, 1, RLENGTH - 1)
  sub(/[[:space:]]+$/, "", spec)
  reason = substr($0, RLENGTH)
  count = ++exclusions
  excl_file[count] = spec
  excl_from[count] = ""
  excl_to[count] = ""
  if (index(spec, ":/")) {
    excl_file[count] = substr(spec, 1, index(spec, ":/") - 1)
    patterns = substr(spec, index(spec, ":/") + 2)
    if (match(patterns, /\/,\//)) {
      excl_from[count] = substr(patterns, 1, RSTART - 1)
      excl_to[count] = substr(patterns, RSTART + 3, length(patterns) - RSTART - 3)
    } else {
      excl_from[count] = substr(patterns, 1, length(patterns) - 1)
    }
  }
  excl_spec[count] = spec
  excl_reason[count] = reason
  mark_lines(count)
  next
}

/^SF:/ {
  file = substr($0, 4)
  sub(/^\.\//, "", file)
  in_rtl = (file ~ /^rtl\//)
  next
}

!in_rtl {
  next
}

/^DA:/ {
  split(substr($0, 4), field, ",")
  id = file SUBSEP field[1]
  if (section > 2 && !(id in line_hits)) next
  if (!(id in line_hits)) line_hits[id] = 0
  line_hits[id] += field[2]
  files[file] = 1
  next
}

/^BRDA:/ {
  split(substr($0, 6), field, ",")
  id = file SUBSEP field[1] SUBSEP field[2] SUBSEP field[3]
  if (section > 2 && !(id in branch_hits)) next
  if (!(id in branch_hits)) branch_hits[id] = 0
  branch_hits[id] += (field[4] == "-") ? 0 : field[4]
  files[file] = 1
  next
}

# Reads the source and marks the lines that exclusion i names
function mark_lines(i,    text, number, inside, found) {
  number = 0
  inside = 0
  found = 0
  while ((getline text < excl_file[i]) > 0) {
    number++
    if (excl_from[i] == "") {
      excl_line[i, number] = 1
      found = 1
    } else if (inside) {
      excl_line[i, number] = 1
      if (text ~ excl_to[i]) inside = 0
    } else if (text ~ excl_from[i]) {
      excl_line[i, number] = 1
      found = 1
      inside = (excl_to[i] != "" && text !~ excl_to[i])
    }
  }
  close(excl_file[i])
  if (!found) {
    printf "FAILED: exclusion matches no line of the source: %s\n", excl_spec[i]
    bad_exclusion = 1
  }
}

function excluded(name, line,    i) {
  for (i = 1; i <= exclusions; i++) {
    if (excl_file[i] == name && ((i, line) in excl_line)) {
      used[i] = 1
      return 1
    }
  }
  return 0
}

function percent(hit, total) {
  return total ? sprintf("%5.1f %%", 100 * hit / total) : "    -  "
}

END {
  for (id in line_hits) {
    split(id, part, SUBSEP)
    if (excluded(part[1], part[2])) {
      excluded_lines++
      continue
    }
    lines[part[1]]++
    if (line_hits[id] > 0) lines_hit[part[1]]++
    if (line_hits[id] == 0) missed[part[1]] = missed[part[1]] " " part[2]
  }
  for (id in branch_hits) {
    split(id, part, SUBSEP)
    if (excluded(part[1], part[2])) {
      excluded_branches++
      continue
    }
    branches[part[1]]++
    if (branch_hits[id] > 0) branches_hit[part[1]]++
  }

  count = 0
  for (name in files) sorted[++count] = name
  for (i = 2; i <= count; i++) {
    name = sorted[i]
    for (j = i - 1; j >= 1 && sorted[j] > name; j--) sorted[j + 1] = sorted[j]
    sorted[j + 1] = name
  }

  printf "RTL line and branch coverage of the %s build\n\n", build
  printf "%-36s %13s %19s\n", "File", "Lines", "Branches"
  for (i = 1; i <= count; i++) {
    name = sorted[i]
    if (!lines[name] && !branches[name]) continue
    printf "%-36s %7d/%-5d%s %6d/%-5d%s\n", name, lines_hit[name], lines[name],
      percent(lines_hit[name], lines[name]), branches_hit[name], branches[name],
      percent(branches_hit[name], branches[name])
    unit = name
    sub(/\/[^\/]*$/, "", unit)
    unit_lines[unit] += lines[name]
    unit_lines_hit[unit] += lines_hit[name]
    unit_branches[unit] += branches[name]
    unit_branches_hit[unit] += branches_hit[name]
    total_lines += lines[name]
    total_lines_hit += lines_hit[name]
    total_branches += branches[name]
    total_branches_hit += branches_hit[name]
  }
  printf "%-36s %7d/%-5d%s %6d/%-5d%s\n\n", "Total", total_lines_hit, total_lines,
    percent(total_lines_hit, total_lines), total_branches_hit, total_branches,
    percent(total_branches_hit, total_branches)

  printf "%-36s %13s %19s\n", "Folder", "Lines", "Branches"
  for (i = 1; i <= count; i++) {
    unit = sorted[i]
    sub(/\/[^\/]*$/, "", unit)
    if (unit == last_unit || !(unit in unit_lines)) continue
    last_unit = unit
    printf "%-36s %7d/%-5d%s %6d/%-5d%s\n", unit, unit_lines_hit[unit], unit_lines[unit],
      percent(unit_lines_hit[unit], unit_lines[unit]), unit_branches_hit[unit],
      unit_branches[unit], percent(unit_branches_hit[unit], unit_branches[unit])
  }
  printf "\n"

  line_pct = total_lines ? 100 * total_lines_hit / total_lines : 0
  branch_pct = total_branches ? 100 * total_branches_hit / total_branches : 0
  printf "Target %d %% in the %s build: lines %.1f %% %s, branches %.1f %% %s\n", target, build,
    line_pct, (line_pct >= target ? "met" : "MISSED"), branch_pct,
    (branch_pct >= target ? "met" : "MISSED")
  printf "Excluded: %d lines and %d branches\n", excluded_lines, excluded_branches
  for (i = 1; i <= exclusions; i++) {
    printf "  %s: %s%s\n", excl_spec[i], excl_reason[i], (used[i] ? "" : " (no point of this build)")
  }
  if (bad_exclusion) exit 1
  if (total_lines == 0 || total_branches == 0 || line_pct < target || branch_pct < target) exit 1
}
