# line and branch figures per file from an lcov record; fails under the target or on a line it does not know
function percent(hit, total) { return total ? 100 * hit / total : 100 }

/^SF:/ { file = substr($0, 4); order[++files] = file; next }
/^DA:/ { split(substr($0, 4), field, ","); lines[file]++; if (field[2] + 0 > 0) lines_hit[file]++; next }
/^BRDA:/ { split(substr($0, 6), field, ","); branches[file]++; if (field[4] != "-" && field[4] + 0 > 0) branches_hit[file]++; next }
/^(TN|LF|LH|BRF|BRH|FN|FNDA|FNF|FNH):/ || /^end_of_record$/ { next }
{ print "coverage: report line not understood: " $0 > "/dev/stderr"; unknown = 1 }

END {
  printf "%-44s %14s %8s %14s %8s\n", "file", "lines", "%", "branches", "%"
  for (i = 1; i <= files; i++) {
    f = order[i]
    printf "%-44s %6d/%-7d %7.1f %6d/%-7d %7.1f\n", f, lines_hit[f], lines[f], percent(lines_hit[f], lines[f]), branches_hit[f], branches[f], percent(branches_hit[f], branches[f])
    total_lines += lines[f]; total_lines_hit += lines_hit[f]
    total_branches += branches[f]; total_branches_hit += branches_hit[f]
  }
  line_figure = percent(total_lines_hit, total_lines)
  branch_figure = percent(total_branches_hit, total_branches)
  printf "%-44s %6d/%-7d %7.1f %6d/%-7d %7.1f\n", "total", total_lines_hit, total_lines, line_figure, total_branches_hit, total_branches, branch_figure
  printf "\nline coverage %.2f%%, branch coverage %.2f%%, target %s%%\n", line_figure, branch_figure, target
  if (unknown || files == 0) exit 2
  if (line_figure < target || branch_figure < target) exit 1
}
