#!/bin/sh
# Writes MODULE_gate, which has the RTL ports of MODULE and holds the synthesized netlist of MODULE
#
# usage: netlist_wrapper.sh MODULE RTL_FILE
set -eu

if [ $# -ne 2 ]; then
  echo "usage: netlist_wrapper.sh MODULE RTL_FILE" >&2
  exit 2
fi

# The netlist packs an unpacked array port into one vector, element 0 in the top bits, which is
# the order of a left-to-right stream
awk -v module="$1" '
  $0 ~ "^module " module "( |$)" { inside = 1 }
  !inside { next }
  { sub("^module " module, "module " module "_gate"); print }
  /^[[:space:]]*(input|output)[[:space:]]/ {
    line = $0
    sub(/[[:space:]]*\/\/.*$/, "", line)
    sub(/,[[:space:]]*$/, "", line)
    unpacked = line ~ /\][[:space:]]*$/
    if (unpacked) sub(/[[:space:]]*\[[^]]*\][[:space:]]*$/, "", line)
    name = line
    sub(/^.*[^A-Za-z0-9_]/, "", name)
    ports++
    if (!unpacked) next
    arrays++
    port[arrays] = name
    output[arrays] = $1 == "output"
  }
  /^\);/ {
    print ""
    for (i = 1; i <= arrays; i++) {
      if (!output[i]) continue
      print "  logic [$bits(" port[i] ")-1:0] " port[i] "_flat;"
      print "  assign {>>{" port[i] "}} = " port[i] "_flat;"
    }
    print ""
    print "  " module " u_netlist ("
    printf "      .*"
    for (i = 1; i <= arrays; i++) {
      if (output[i]) printf ",\n      .%s(%s_flat)", port[i], port[i]
      else printf ",\n      .%s({>>{%s}})", port[i], port[i]
    }
    print "\n  );"
    print ""
    print "endmodule"
    exit
  }
  END {
    if (!ports) {
      print "netlist_wrapper: no ports of " module " found" > "/dev/stderr"
      exit 1
    }
  }
' "$2"
