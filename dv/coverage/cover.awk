# Cover points of the checkers against a merged coverage data file and known_uncovered.txt. Arguments:
# the checker sources, then the known list, then the data file

BEGIN {
  failed = 0
  known_file = ARGV[ARGC - 2]
  data_file = ARGV[ARGC - 1]
}

# Declared points, in source order
FILENAME != known_file && FILENAME != data_file {
  if ($0 ~ /^[ \t]*\/\//) next
  if ($0 ~ /cover property/) {
    label = $0
    if (!sub(/^[ \t]*/, "", label) || label !~ /^[A-Za-z_][A-Za-z0-9_]*[ \t]*:[ \t]*cover property/) {
      printf "%s:%d: a cover property without a name of its own line\n", FILENAME, FNR
      failed = 1
      next
    }
    sub(/[ \t]*:.*$/, "", label)
    if (label in declared) {
      printf "%s:%d: %s is declared twice\n", FILENAME, FNR, label
      failed = 1
      next
    }
    declared[label] = FILENAME
    order[++points] = label
    checker = FILENAME
    sub(/^.*\//, "", checker)
    sub(/\.sv$/, "", checker)
    unit[label] = checker
  }
  next
}

# Points that no test reaches yet: the name, then the reason
FILENAME == known_file {
  if ($0 ~ /^[ \t]*#/ || NF == 0) next
  if (NF < 2) {
    printf "%s:%d: %s has no reason\n", FILENAME, FNR, $1
    failed = 1
    next
  }
  known[$1] = FNR
  next
}

# Every user point that a checker of dv/coverage left, summed over instances and benches
/^C '/ {
  split($0, field, "\001")
  file = ""
  type = ""
  name = ""
  for (i = 2; i in field; i++) {
    split(field[i], pair, "\002")
    if (pair[1] == "f") file = pair[2]
    else if (pair[1] == "t") type = pair[2]
    else if (pair[1] == "o") name = pair[2]
  }
  if (type != "user" || file !~ /dv\/coverage\//) next
  count = $0
  sub(/^.*' /, "", count)
  seen[name] = 1
  hits[name] += count
}

END {
  for (name in known) {
    if (!(name in declared)) {
      printf "%s:%d: %s is no cover point of the checkers\n", known_file, known[name], name
      failed = 1
    }
  }
  if (points == 0) {
    print "cover: no cover point declared"
    exit 1
  }

  printf "%-16s %-40s %10s  %s\n", "checker", "cover point", "hits", "status"
  reached = 0
  listed = 0
  for (i = 1; i <= points; i++) {
    name = order[i]
    if (!(name in seen)) {
      status = "MISSING, no bench holds it"
      failed = 1
    } else if (hits[name] > 0) {
      status = "reached"
      reached++
      if (name in known) status = "reached, but listed in " known_file ": update the list"
    } else if (name in known) {
      status = "not reached, known"
      listed++
    } else {
      status = "NOT REACHED"
      failed = 1
    }
    printf "%-16s %-40s %10s  %s\n", unit[name], name, (name in seen) ? hits[name] : "-", status
  }
  printf "cover: %d points, %d reached, %d known not reached, %d open\n", points, reached, listed,
    points - reached - listed
  exit failed
}
