#!/usr/bin/env bash
# Prove a channel slots mutant equivalent with the miter harness kd_fv_kex_slots_pair
set -euo pipefail

usage="usage: pair.sh ID [-e LINE OLD NEW]..."
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
out=${MUTANT_BUILD:-$root/build/mutants}/pair
id=${1:?$usage}
shift

# -e makes one more change in the mutated copy, to check that the miter catches a real difference
extra=()
while [[ $# -gt 0 ]]; do
  case $1 in
    -e) extra+=("$2" "$3" "$4"); shift 4 ;;
    *) echo "$usage" >&2; exit 2 ;;
  esac
done

IFS=$'\t' read -r _ file line _ old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$here/mutants.tsv")
[[ $file == rtl/kex/kd_kex_slots.v ]] || { echo "$id is not in kd_kex_slots"; exit 2; }

# The mutated copy is renamed so that both copies build into one harness.
work=$out/$id
rm -rf "$work"
mkdir -p "$work"
cp "$root/$file" "$work/kd_kex_slots_mut.v"
change() {
  OLD=$2 NEW=$3 perl -i -pe 'if ($. == '"$1"') { my $at = index($_, $ENV{OLD}); $found = $at >= 0; substr($_, $at, length $ENV{OLD}) = $ENV{NEW} if $found } END { exit($found ? 0 : 1) }' "$work/kd_kex_slots_mut.v" ||
    { echo "old text not on line $1"; exit 1; }
}
change "$line" "$old" "$new"
for ((at = 0; at < ${#extra[@]}; at += 3)); do
  change "${extra[@]:at:3}"
done
sed -i 's/^module kd_kex_slots (/module kd_kex_slots_mut (/' "$work/kd_kex_slots_mut.v"

cat >"$work/pair.sby" <<SBY
[options]
mode ${PAIR_MODE:-prove}
depth ${PAIR_DEPTH:-4}

[engines]
smtbmc ${PAIR_KEEP:+--keep-going }bitwuzla

[script]
read_slang -I. -DPAIR_$id kd_kex_queue.v kd_kex_port.v kd_kex_slots.v kd_kex_slots_mut.v kd_fv_kex_slots_pair.sv --top kd_fv_kex_slots_pair
prep -top kd_fv_kex_slots_pair
flatten
memory_map
opt -fast
opt_clean

[files]
$root/rtl/include/kd_kex.vh
$root/rtl/kex/kd_kex_queue.v
$root/rtl/kex/kd_kex_port.v
$root/rtl/kex/kd_kex_slots.v
$work/kd_kex_slots_mut.v
$here/harness/kd_fv_kex_slots_pair.sv
SBY

cd "$work"
sby -f pair.sby >pair.log 2>&1 && echo "$id proved equivalent" || { echo "$id not proved, see $work/pair.log"; exit 1; }
