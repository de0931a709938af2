# covergroup bins and cover properties, each hit or missed
/^#/ { next }

{
  body = $0
  sub(/^C '/, "", body)
  hits = body
  sub(/' [0-9]+$/, "", body)
  sub(/.*' /, "", hits)
  delete key
  count = split(body, pair, "\001")
  for (i = 1; i <= count; i++) {
    split(pair[i], part, "\002")
    key[part[1]] = part[2]
  }
  if (key["t"] != "covergroup" && key["t"] != "user") next
  name = key["h"]
  if (!(name in total)) order[++points] = name
  total[name] += hits
}

END {
  print ""
  print "cover points"
  for (i = 1; i <= points; i++) {
    name = order[i]
    printf "%-7s %10d  %s\n", (total[name] > 0 ? "hit" : "missed"), total[name], name
    if (total[name] > 0) hit++
  }
  printf "%d of %d cover points hit\n", hit, points
}
