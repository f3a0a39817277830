# Turns dv/coverage/exclusions.txt into coverage_off lines of a Verilator control file. Run from the
# repository root, since the rules name files from there

BEGIN {
  FS = "[ \t]*[|][ \t]*"
  print "`verilator_config"
  failed = 0
}

/^[ \t]*#/ || NF == 0 { next }

NF != 4 {
  printf "%s:%d: expected four fields separated by |\n", FILENAME, FNR > "/dev/stderr"
  failed = 1
  next
}

{
  rule = FNR
  pattern = $1
  sub(/^[ \t]+/, "", pattern)
  first = $2
  last = $3
  regions = 0

  command = "ls -1 " pattern " 2>/dev/null"
  while ((command | getline file) > 0) {
    line = 0
    start = 0
    while ((getline text < file) > 0) {
      line++
      gsub(/^[ \t]+|[ \t]+$/, "", text)
      if (!start && text == first) start = line
      else if (start && text == last) {
        printf "coverage_off -file \"*%s\" -lines %d-%d\n", file, start, line
        regions++
        start = 0
      }
    }
    close(file)
    if (start) {
      printf "%s:%d: region from line %d of %s has no end\n", FILENAME, rule, start, file > "/dev/stderr"
      failed = 1
    }
  }
  close(command)

  if (regions == 0) {
    printf "%s:%d: no region of the rule is found\n", FILENAME, rule > "/dev/stderr"
    failed = 1
  }
}

END { exit failed }
