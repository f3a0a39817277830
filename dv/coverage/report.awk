# Sums the line and branch points of a merged coverage data file for each file under rtl/, each unit
# (folder) and the whole RTL, and fails when either total is below the target. Verilator keeps a point
# for every instance and parameter set of a module, so points are first merged by their place in the
# source, and a place counts as hit when any instance in any bench hit it

BEGIN {
  FS = "\001"
  if (target == "") {
    print "report.awk: no target given" > "/dev/stderr"
    exit 2
  }
}

/^C '/ {
  file = ""
  type = ""
  line = ""
  column = ""
  kind = ""
  for (i = 2; i <= NF; i++) {
    split($i, pair, "\002")
    if (pair[1] == "f") file = pair[2]
    else if (pair[1] == "t") type = pair[2]
    else if (pair[1] == "l") line = pair[2]
    else if (pair[1] == "n") column = pair[2]
    else if (pair[1] == "o") kind = pair[2]
  }
  count = $NF
  sub(/^.*' /, "", count)
  if (file !~ /^rtl\// || (type != "line" && type != "branch")) next

  place = file SUBSEP type SUBSEP line SUBSEP column SUBSEP kind
  if (!(place in taken)) {
    taken[place] = 0
    placed[++places] = place
  }
  if (count + 0 > 0) taken[place] = 1
}

function share(name, type) {
  if (points[name, type] == 0) return sprintf("%22s", "-")
  return sprintf("%6.1f%% (%5d/%5d)", 100 * hit[name, type] / points[name, type], hit[name, type], points[name, type])
}

function row(name) {
  printf "%-32s %s %s\n", name, share(name, "line"), share(name, "branch")
}

END {
  if (target == "") exit 2
  for (i = 1; i <= places; i++) {
    split(placed[i], field, SUBSEP)
    file = field[1]
    type = field[2]
    unit = file
    sub(/\/[^\/]*$/, "", unit)
    files[file] = 1
    units[unit] = 1
    points[file, type]++
    points[unit, type]++
    points["total", type]++
    if (taken[placed[i]]) {
      hit[file, type]++
      hit[unit, type]++
      hit["total", type]++
    }
  }
  if (points["total", "line"] == 0) {
    print "coverage: no line points of rtl/ in the data"
    exit 1
  }

  printf "%-32s %22s %22s\n", "file", "lines", "branches"
  count = 0
  for (file in files) list[++count] = file
  sort(list, count)
  for (i = 1; i <= count; i++) row(list[i])

  print ""
  printf "%-32s %22s %22s\n", "unit", "lines", "branches"
  count = 0
  for (unit in units) list[++count] = unit
  sort(list, count)
  for (i = 1; i <= count; i++) row(list[i])
  row("total")

  failed = 0
  split("line branch", types, " ")
  for (i = 1; i <= 2; i++) {
    type = types[i]
    if (points["total", type] == 0 || 100 * hit["total", type] < target * points["total", type]) {
      printf "coverage: %s coverage is below %d%%\n", type, target
      failed = 1
    }
  }
  if (!failed) printf "coverage: lines and branches at or above %d%%\n", target
  exit failed
}

# Insertion sort, since mawk has no asort
function sort(array, size,    i, j, value) {
  for (i = 2; i <= size; i++) {
    value = array[i]
    for (j = i - 1; j >= 1 && array[j] > value; j--) array[j + 1] = array[j]
    array[j + 1] = value
  }
}
