#!/usr/bin/env bash
# Draw lines for the mutation table and pick each one's fault
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
since=
if [[ ${1:-} == --since ]]; then
  since=$2
  shift 2
fi
count=${1:-30}
shift || true
only=("$@")
units=(lrx ltx frm fec sec ohp mgt tcm tti kex)
# a shared file drawn as a unit of its own
single=(rtl/common/kd_ram_1p.v)
min_rows=4

cd "$root"
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# the test that owns each file
test_for() {
  case $1 in
    rtl/lrx/*) echo test-lrx ;;
    rtl/ltx/*) echo test-ltx ;;
    rtl/frm/kd_frm_scr.v) echo test-frm-scr ;;
    rtl/frm/kd_frm_txgen.v) echo test-frm-txg ;;
    rtl/frm/kd_frm_rx.v) echo test-frm-rx ;;
    rtl/frm/*) echo test-frm-chain ;;
    rtl/fec/kd_fenc.v) echo test-fenc ;;
    rtl/fec/*) echo test-fdec ;;
    rtl/sec/kd_aes* | rtl/sec/kd_ghs*) echo test-aes ;;
    rtl/sec/*) echo test-sec-basic ;;
    rtl/ohp/*) echo test-ohp ;;
    rtl/mgt/*) echo test-mgt ;;
    rtl/tcm/*) echo test-tcm ;;
    rtl/tti/* | rtl/common/kd_ram_1p.v) echo test-tti ;;
    rtl/kex/kd_kex_eng.v | rtl/kex/kd_kex_aes.v | rtl/kex/kd_kex_ghash.v) echo test-kex-eng ;;
    rtl/kex/kd_kex_mem.v) echo test-kex-unit-ecc ;;
    rtl/kex/kd_kex_keys.v) echo test-kex-unit-zeroize ;;
    rtl/kex/kd_kex_cnt.v) echo test-kex-unit-drops ;;
    rtl/kex/kd_kex_regs.v) echo test-kex-unit-refusals ;;
    rtl/kex/*) echo test-kex-unit-chaos ;;
  esac
}

# candidates with their unit in front
files=()
for unit in "${units[@]}"; do
  files+=(rtl/"$unit"/*.v)
done
files+=("${single[@]}")
perl "$here/operators.pl" list "${files[@]}" | sort -t$'\t' -k1,1 -k2,2n |
  awk -F'\t' -v OFS='\t' '{ n = split($1, path, "/"); unit = path[2]
    if (unit == "common") { unit = path[n]; sub(/\.v$/, "", unit) }
    print unit, $0 }' >"$work/candidates"

# With --since, only lines added or edited after that commit stay candidates
if [[ -n $since ]]; then
  for file in "${files[@]}"; do
    git diff -U0 "$since" -- "$file" | awk -v file="$file" -v OFS='\t' '
      /^@@/ { split($3, span, ","); first = substr(span[1], 2); size = (2 in span) ? span[2] : 1
        for (n = first; n < first + size; n++) print file, n }'
  done >"$work/changed"
  awk -F'\t' 'NR == FNR { keep[$1 "\t" $2] = 1; next } ($2 "\t" $3) in keep' "$work/changed" "$work/candidates" >"$work/kept"
  mv "$work/kept" "$work/candidates"
fi

# Quota per unit and kind over every candidate, drawn or not: half control, half datapath, each by
# largest remainder. With units named, only their quotas are kept, and each gets at least
# min_rows, half of them control.
awk -F'\t' -v total="$count" -v only="${only[*]}" -v floor=$((min_rows / 2)) '
  { key = $1 "\t" $4; lines[key]++; kind[$4]++ }
  END {
    half["control"] = int(total / 2); half["datapath"] = total - int(total / 2)
    for (key in lines) {
      split(key, part, "\t")
      exact = half[part[2]] * lines[key] / kind[part[2]]
      quota[key] = int(exact); rest[key] = exact - int(exact); given[part[2]] += int(exact)
    }
    for (k in half) {
      while (given[k] < half[k]) {
        best = ""
        for (key in rest) { split(key, part, "\t"); if (part[2] == k && (best == "" || rest[key] > rest[best] || (rest[key] == rest[best] && key < best))) best = key }
        quota[best]++; rest[best] = -1; given[k]++
      }
    }
    split(only, names, " "); for (i in names) named[names[i]] = 1
    for (key in quota) {
      split(key, part, "\t")
      if (only == "") print key "\t" quota[key]
      else if (part[1] in named) print key "\t" (quota[key] < floor ? floor : quota[key])
    }
  }' "$work/candidates" >"$work/quota"

# less lines already in the table
next_id=1
if [[ -f $table ]]; then
  tail -n +2 "$table" | cut -f2,3 >"$work/drawn"
  grep -v -F -f <(sed 's/^/\t/; s/$/\t/' "$work/drawn") "$work/candidates" >"$work/fresh" || true
  mv "$work/fresh" "$work/candidates"
  next_id=$(($(tail -n +2 "$table" | cut -f1 | tr -d M | sort -n | tail -n 1 | sed 's/^0*//') + 1))
else
  printf 'id\tfile\tline\toperator\told\tnew\tkind\ttest\n' >"$table"
fi

# one shuffle with a fixed source, then fill each quota in drawn order
shuf --random-source=<(yes kildare) "$work/candidates" |
  awk -F'\t' -v OFS='\t' 'NR == FNR { quota[$1 "\t" $2] = $3; next }
    { key = $1 "\t" $4; if (taken[key] < quota[key]) { taken[key]++; $1 = ""; print substr($0, 2) } }' \
    "$work/quota" - | sort -t$'\t' -k1,1 -k2,2n >"$work/drawn"

id=$next_id
while IFS=$'\t' read -r file line kind _; do
  IFS=$'\t' read -r operator old new < <(perl "$here/operators.pl" pick "$id" "$file" "$line")
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$operator" "$old" "$new" "$kind" "$(test_for "$file")" >>"$table"
  id=$((id + 1))
done <"$work/drawn"

echo "$((id - next_id)) rows added to $table"
