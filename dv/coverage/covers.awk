# Hits of every cover property in the RTL, summed over instances, from merged Verilator data.
# Usage: awk -f covers.awk MERGED.dat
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
  if (value["t"] != "user" || value["f"] !~ /^rtl\//) next
  id = sprintf("%s:%s %s", value["f"], value["l"], value["o"])
  if (!(id in total)) {
    total[id] = 0
    order[++points] = id
  }
  total[id] += hits
}

END {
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
  printf "\n%d of %d cover properties hit\n", hit, points
}
