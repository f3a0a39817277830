#!/bin/sh
# Elaborates one build with Yosys: the checks of elab.ys, then the predictor units that the build's
# options call for, each present with its flops or absent without a wire or cell under its name
#
# usage: elab.sh FILE_LIST LOG
set -eu

if [ $# -ne 2 ]; then
  echo "usage: elab.sh FILE_LIST LOG" >&2
  exit 2
fi
list=$1
log=$2

option() {
  sed -n "s/^+define+GL_$1=\([01]\)\$/\1/p" "$list"
}
vp=$(option VP_EN)
vpf=$(option VPF_EN)
mdp=$(option MDP_EN)
if [ -z "$vp" ] || [ -z "$vpf" ] || [ -z "$mdp" ]; then
  echo "elab: $list does not set each of GL_VP_EN, GL_VPF_EN and GL_MDP_EN" >&2
  exit 1
fi

# Module checks run on the hierarchy, name checks on the flattened netlist
modules=""
names=""
unit() {
  if [ "$3" = 1 ]; then
    modules="$modules; select -assert-min 1 $1\$*"
    names="$names; select -assert-min 1 c:*$2.* t:*dff* %i"
  else
    modules="$modules; select -assert-none $1\$*"
    names="$names; select -assert-none w:*$2.* c:*$2.*"
  fi
}
unit gl_at u_at $((vp | vpf))
unit gl_vt u_vt "$vp"
unit gl_vpf u_vpf "$vpf"
unit gl_mdp u_mdp "$mdp"

if ! "${YOSYS:-yosys}" -q -l "$log" -p "read_slang -D SYNTHESIS -f $list --top gl_lsu --keep-hierarchy; script syn/elab.ys$modules; flatten$names" \
  > /dev/null 2>&1; then
  echo "elab: $list failed, see $log" >&2
  grep -E "ERROR|Assertion|assert" "$log" | head -n 5 >&2
  exit 1
fi
echo "elab: $list clean (VP_EN=$vp VPF_EN=$vpf MDP_EN=$mdp)"
