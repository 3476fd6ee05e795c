#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the unchanged unit with eqy
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
out=${MUTANT_BUILD:-$(cd "$here/../.." && pwd)/build/mutants}
id=$1
depth=${2:-5}
# parameter values of the instance to prove, NAME=VALUE, when they differ from the defaults
shift $(($# < 2 ? $# : 2))
params=("$@")

file=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$here/mutants.tsv")
top=$(basename "$file" .v)
unit=$(dirname "$file")
[[ -d $out/base && -d $out/$id ]] || { echo "run run.sh $id first"; exit 1; }

# Gold is the unchanged copy, gate the mutated one. The RAM macro model is read as a black box,
# so the macro form of a RAM wrapper compares at the macro pins.
design() {
  echo "read_verilog -lib $1/dv/ram/fakeram7_256x32.v"
  if [[ $unit == rtl/common ]]; then
    echo "read -sv -I $1/rtl/include $1/rtl/common/*.v"
  else
    echo "read -sv -I $1/rtl/include $1/rtl/common/*.v $1/$unit/*.v"
  fi
  for param in "${params[@]}"; do
    echo "chparam -set ${param%%=*} ${param#*=} $top"
  done
  echo "prep -top $top"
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
  echo "[strategy sat]"
  echo "use sat"
  echo "depth $depth"
} >"$id.eqy"
eqy -f "$id.eqy" >"$id.log" 2>&1 && echo "$id proved equivalent" || { echo "$id not proved, see $out/eqy/$id.log"; exit 1; }
