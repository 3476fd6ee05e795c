#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the unchanged unit with eqy
set -euo pipefail

usage="usage: prove.sh ID [DEPTH] [NAME=VALUE...] [-u NET]... [-m NET,NET]... [-h HARNESS] [-r CLOCKS:RESETS] [-p]"
here=$(cd "$(dirname "$0")" && pwd)
out=${MUTANT_BUILD:-$(cd "$here/../.." && pwd)/build/mutants}
jobs=${PROVE_JOBS:-2}
id=${1:?$usage}
shift
depth=5
if [[ ${1:-} =~ ^[0-9]+$ ]]; then
  depth=$1
  shift
fi

# NAME=VALUE sets a parameter of the top, -u leaves a net out of the matching on both sides, -m
# proves the partitions of two nets as one, -h proves a harness from dv/mutants/harness that wires
# the mutated module to its readers, -r starts both sides from the state after a reset on the named
# clocks and active-low resets (clk,pclk:rst_n,presetn), and -p tries PDR on the partitions that
# SAT induction leaves unproved.
params=()
unmatched=()
merged=()
harness=
reset=
engine=sat
while [[ $# -gt 0 ]]; do
  case $1 in
    -u) unmatched+=("$2"); shift 2 ;;
    -m) merged+=("${2/,/ }"); shift 2 ;;
    -h) harness=$2; shift 2 ;;
    -r) reset=$2; shift 2 ;;
    -p) engine=pdr; shift ;;
    *=*) params+=("$1"); shift ;;
    *) echo "$usage" >&2; exit 2 ;;
  esac
done

file=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$here/mutants.tsv")
top=$(basename "$file" .v)
unit=$(dirname "$file")
[[ -d $out/base && -d $out/$id ]] || { echo "run run.sh $id first"; exit 1; }

# A harness reads every unit, is flattened, and is proved at its own ports.
sources() {
  if [[ -n $harness ]]; then
    local dir list="$1/rtl/common/*.v"
    for dir in "$1"/rtl/*/; do
      [[ $dir == */common/ || $dir == */include/ ]] || list+=" $dir*.v"
    done
    echo "$list $here/harness/$harness.v"
  elif [[ $unit == rtl/common ]]; then
    echo "$1/rtl/common/*.v"
  else
    echo "$1/rtl/common/*.v $1/$unit/*.v"
  fi
}

# Gold is the unchanged copy, gate the mutated one. The RAM macro model is read as a black box,
# so the macro form of a RAM wrapper compares at the macro pins.
design() {
  local module=${harness:-$top}
  echo "read_verilog -lib $1/dv/ram/fakeram7_256x32.v"
  echo "read -sv -I $1/rtl/include $(sources "$1")"
  for param in "${params[@]}"; do
    echo "chparam -set ${param%%=*} ${param#*=} $module"
  done
  echo "prep -top $module"
  [[ -z $harness ]] || echo "flatten"
  if [[ -n $reset ]]; then
    local clocks=${reset%%:*} resets=${reset#*:}
    echo "sim -clock ${clocks//,/ -clock } -resetn ${resets//,/ -resetn } -rstlen 1 -n 1 -w"
  fi
}

mkdir -p "$out/eqy"
cd "$out/eqy"
{
  echo "[gold]"
  design "$out/base"
  echo
  echo "[gate]"
  design "$out/$id"
  echo
  if [[ ${#unmatched[@]} -gt 0 ]]; then
    echo "[match ${harness:-$top}]"
    for net in "${unmatched[@]}"; do
      echo "gold-nomatch $net"
      echo "gate-nomatch $net"
    done
    echo
  fi
  if [[ ${#merged[@]} -gt 0 ]]; then
    echo "[partition ${harness:-$top}]"
    for pair in "${merged[@]}"; do
      echo "merge $pair"
    done
    echo
  fi
  echo "[strategy sat]"
  echo "use sat"
  echo "depth $depth"
  if [[ $engine == pdr ]]; then
    echo
    echo "[strategy pdr]"
    echo "use sby"
    echo "engine abc pdr"
  fi
} >"$id.eqy"
eqy -j "$jobs" -f "$id.eqy" >"$id.log" 2>&1 && echo "$id proved equivalent" || { echo "$id not proved, see $out/eqy/$id.log"; exit 1; }
