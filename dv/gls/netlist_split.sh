#!/bin/sh
# Splits a Yosys netlist into one file per module and lists the modules that the top instantiates
#
# usage: netlist_split.sh NETLIST TOP OUT_DIR
set -eu

if [ $# -ne 3 ]; then
  echo "usage: netlist_split.sh NETLIST TOP OUT_DIR" >&2
  exit 2
fi
netlist=$1
top=$2
out=$3

rm -rf "$out"
mkdir -p "$out"

# Yosys names a kept module by its RTL module and instance path (\gl_dc$gl_lsu.u_dc), which is no
# file name that Verilator's -y search can find. Every module is renamed to a plain identifier, at
# its declaration and at every instance, and written to NAME.v.
awk -v out="$out" -v top="$top" '
  function plain(name) {
    sub(/^\\/, "", name)
    gsub(/[^A-Za-z0-9_]/, "_", name)
    return name
  }
  FNR == NR {
    if ($1 == "module") {
      name = $2
      sub(/\(.*$/, "", name)
      if (plain(name) in taken) {
        print "netlist_split: two modules map onto " plain(name) > "/dev/stderr"
        failed = 1
        exit 1
      }
      taken[plain(name)] = 1
      rename[name] = plain(name)
    }
    next
  }
  $1 == "module" {
    name = $2
    sub(/\(.*$/, "", name)
    current = rename[name]
    file = out "/" current ".v"
    sub(/^module[ \t]+[^ \t(]+/, "module " current)
  }
  current == "" { next }
  NF >= 2 && ($1 in rename) {
    if (current == top && !($1 in listed)) {
      listed[$1] = 1
      print rename[$1] > (out "/units.txt")
    }
    sub(/^[ \t]*[^ \t]+/, "  " rename[$1])
  }
  { print > file }
  $1 == "endmodule" {
    close(file)
    current = ""
  }
  END {
    if (failed) exit 1
    if (!(top in taken)) {
      print "netlist_split: no module " top " in the netlist" > "/dev/stderr"
      exit 1
    }
  }
' "$netlist" "$netlist"

[ -s "$out/units.txt" ] || {
  echo "netlist_split: $top instantiates no module of the netlist" >&2
  exit 1
}
echo "netlist_split: $(ls "$out" | grep -c '\.v$') modules, $(wc -l < "$out/units.txt") below $top"
