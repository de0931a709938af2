# keeps the line and branch points of rtl/ that no exclusion names
function glob_to_regex(glob) {
  gsub(/[.+^$(){}|\[\]]/, "\\\\&", glob)
  gsub(/\*/, ".*", glob)
  gsub(/\?/, ".", glob)
  return "^" glob "$"
}

# the unit testbenches name sources through their own folder (dv/unit/qm/../../../rtl/...)
function normalize(path,    count, part, kept, i, result) {
  count = split(path, part, "/")
  kept = 0
  for (i = 1; i <= count; i++) {
    if (part[i] == "." || part[i] == "") continue
    if (part[i] == ".." && kept > 0 && stack[kept] != "..") kept--
    else stack[++kept] = part[i]
  }
  result = stack[1]
  for (i = 2; i <= kept; i++) result = result "/" stack[i]
  return result
}

BEGIN {
  while ((getline entry < exclusions) > 0) {
    if (entry ~ /^[[:space:]]*(#|$)/) continue
    split(entry, word, /[[:space:]]+/)
    if (word[1] == "file") {
      file_rule[++files] = glob_to_regex(word[2])
    } else if (word[1] == "module") {
      module_rule[word[2]] = 1
    } else if (word[1] == "lines") {
      colon = index(word[2], ":")
      range = substr(word[2], colon + 1)
      lines_file[++ranges] = substr(word[2], 1, colon - 1)
      split(range, bound, "-")
      lines_first[ranges] = bound[1] + 0
      lines_last[ranges] = (bound[2] == "" ? bound[1] : bound[2]) + 0
    }
  }
}

/^#/ { print; next }

{
  body = $0
  sub(/^C '/, "", body)
  sub(/' [0-9]+$/, "", body)
  delete key
  count = split(body, pair, "\001")
  for (i = 1; i <= count; i++) {
    split(pair[i], part, "\002")
    key[part[1]] = part[2]
  }
  if (key["t"] != "line" && key["t"] != "branch") next
  path = normalize(key["f"])
  if (path != key["f"]) {
    sub("\001f\002[^\001']*", "\001f\002" path)
    key["f"] = path
  }
  if (key["f"] !~ /^rtl\//) next
  for (i = 1; i <= files; i++) if (key["f"] ~ file_rule[i]) next
  module = key["page"]
  sub(/^v_[a-z]+\//, "", module)
  if (module in module_rule) next
  for (i = 1; i <= ranges; i++)
    if (key["f"] == lines_file[i] && key["l"] >= lines_first[i] && key["l"] <= lines_last[i]) next
  print
}
