# Hits of the test plan's cover points and of the cover properties in the RTL, summed over
# instances and tests. Exits 1 when a point of the test plan is missing or not hit.
# Usage: awk -f covers.awk POINTS MERGED.dat
FNR == NR {
  if ($0 ~ /^[[:space:]]*(#|$)/) next
  name = $1
  text = $0
  sub(/^[[:space:]]*[^[:space:]]+[[:space:]]+/, "", text)
  planned[++plan_count] = name
  plan_text[name] = text
  plan_hits[name] = -1
  next
}

/^C '/ {
  record = $0
  hits = record
  sub(/.*' /, "", hits)
  sub(/^C '/, "", record)
  sub(/' [0-9]+$/, "", record)
  count = split(record, field, "\001")
  delete value
  for (i = 2; i <= count; i++) {
    split(field[i], pair, "\002")
    value[pair[1]] = pair[2]
  }
  if (value["t"] != "user") next
  if (value["f"] ~ /^dv\/coverage\//) {
    if (value["o"] in plan_hits) {
      if (plan_hits[value["o"]] < 0) plan_hits[value["o"]] = 0
      plan_hits[value["o"]] += hits
    }
    next
  }
  if (value["f"] !~ /^rtl\//) next
  id = sprintf("%s:%s %s", value["f"], value["l"], value["o"])
  if (!(id in total)) {
    total[id] = 0
    order[++points] = id
  }
  total[id] += hits
}

END {
  printf "\nCover points of the test plan (hits summed over instances and tests)\n\n"
  for (i = 1; i <= plan_count; i++) {
    name = planned[i]
    state = plan_hits[name] < 0 ? "  MISSING" : plan_hits[name] == 0 ? "  NOT HIT" : ""
    printf "%-24s %-62s %8d%s\n", name, plan_text[name], (plan_hits[name] < 0 ? 0 : plan_hits[name]), state
    if (plan_hits[name] > 0) plan_hit++
    else unhit = unhit " " name
  }
  printf "\n%d of %d cover points of the test plan hit\n", plan_hit, plan_count

  for (i = 2; i <= points; i++) {
    id = order[i]
    for (j = i - 1; j >= 1 && order[j] > id; j--) order[j + 1] = order[j]
    order[j + 1] = id
  }
  printf "\nCover properties in the RTL (hits summed over instances)\n\n"
  for (i = 1; i <= points; i++) {
    split(order[i], part, " ")
    printf "%-44s %-26s %10d%s\n", part[1], part[2], total[order[i]],
      (total[order[i]] ? "" : "  NOT HIT")
    if (total[order[i]]) hit++
  }
  printf "\n%d of %d cover properties in the RTL hit\n", hit, points

  if (plan_count == 0) {
    print "FAILED: no cover points of the test plan listed"
    exit 1
  }
  if (unhit != "") {
    print "FAILED: cover points of the test plan not hit:" unhit
    exit 1
  }
}
