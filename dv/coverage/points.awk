# covergroup bins and cover properties, each hit, missed or ignored; fails on a miss
function fail(message) {
  print "coverage: " message > "/dev/stderr"
  failed = 1
}

# Verilator does not take the ignore_bins of a cross and still counts the bin, so the ignore_bins
# lines of the covergroup source are read here. Each needs a comment above it with the reason.
function read_ignores(file,    line, text, reason, group, cross, part, name) {
  while ((getline line < file) > 0) {
    text = line
    sub(/^[[:space:]]+/, "", text)
    if (text ~ /^covergroup /) {
      group = text
      sub(/^covergroup[[:space:]]+/, "", group)
      sub(/[^A-Za-z0-9_].*/, "", group)
    } else if (text ~ /^[A-Za-z0-9_]+[[:space:]]*:[[:space:]]*cross[[:space:]]/) {
      cross = text
      sub(/[[:space:]]*:.*/, "", cross)
    } else if (text ~ /^\/\//) {
      reason = (reason == "" ? "" : reason " ") substr(text, 3)
      sub(/^[[:space:]]+/, "", reason)
      continue
    } else if (text ~ /^ignore_bins[[:space:]]/) {
      if (match(text, /binsof[[:space:]]*\([A-Za-z0-9_]+\.[A-Za-z0-9_]+\)[[:space:]]*&&[[:space:]]*binsof[[:space:]]*\([A-Za-z0-9_]+\.[A-Za-z0-9_]+\)/) == 0) {
        fail("ignore bin not understood in " file ": " text)
      } else if (reason == "") {
        fail("ignore bin without a reason in " file ": " text)
      } else {
        split(substr(text, RSTART, RLENGTH), part, /[().]/)
        name = group "." cross "." part[3] "_x_" part[6]
        ignored[name] = reason
        named[name] = 0
      }
      continue
    }
    reason = ""
  }
  close(file)
}

BEGIN {
  count = split(sources, source, " ")
  for (i = 1; i <= count; i++) read_ignores(source[i])
}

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
    if (name in ignored) {
      named[name] = 1
      state = "ignored"
      if (total[name] > 0) fail("ignored bin hit, so its reason does not hold: " name)
    } else {
      state = total[name] > 0 ? "hit" : "missed"
      if (total[name] > 0) hit++
      else fail("cover point missed: " name)
    }
    printf "%-7s %10d  %s\n", state, total[name], name
  }
  for (name in named)
    if (!named[name]) fail("ignore bin names no cover point in the data: " name)
  ignores = length(ignored)
  printf "%d of %d cover points hit, %d ignored\n", hit, points - ignores, ignores
  if (points == 0) fail("no cover points in the data")
  exit failed
}
