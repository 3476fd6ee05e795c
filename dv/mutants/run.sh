#!/usr/bin/env bash
# Apply each mutant of the table to its own copy and run the unit's test on it
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=${MUTANT_TABLE:-$here/mutants.tsv}
waivers=${MUTANT_WAIVERS:-$here/waivers.tsv}
out=${MUTANT_BUILD:-$root/build/mutants}
limit=${MUTANT_TIMEOUT:-600}
jobs=${MUTANT_JOBS:-2}
model_lib=${MUTANT_MODEL_LIB:-$root/${BUILD:-build}/model/libkdmodel.so}

# Fresh copy of the sources, with the model library of the tree. The copy keeps the time stamps,
# so make in the copy finds the library newer than its sources and links it as it is. Should a
# model source have changed since, make compiles the library in the copy as before.
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r --preserve=timestamps "$root/rtl" "$root/dv" "$root/tools" "$root/pnr" "$root/syn" "$root/Makefile" "$1/"
  if [[ -f $model_lib ]]; then
    mkdir -p "$1/build/model"
    cp --preserve=timestamps "$model_lib" "$1/build/model/"
  fi
}

# first line of the log that says why the test stopped
reason() {
  local text
  text=$(grep -v -E '^(make(\[[0-9]+\])?:|cc |gcc |clang )' "$1")
  { grep -m1 -E '\b(ERROR|FATAL|KD-FAIL|FAIL)\b' <<<"$text" || grep -i -m1 -E 'error|fatal|fail|mismatch' <<<"$text"; } | cut -c1-160
}

# run one row: copy, apply on exactly that line, build check, test
run_one() {
  local id=$1 file line operator old new kind test dir result note rc
  IFS=$'\t' read -r _ file line operator old new kind test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  dir=$out/$id
  copy_tree "$dir"

  if ! OLD=$old NEW=$new perl -i -pe 'if ($. == '"$line"') { my $at = index($_, $ENV{OLD}); $found = $at >= 0; substr($_, $at, length $ENV{OLD}) = $ENV{NEW} if $found } END { exit($found ? 0 : 1) }' "$dir/$file"; then
    result=no-build
    note="old text not on line $line"
  elif ! (cd "$dir" && slang --quiet -F rtl/kd_otne.f --top kd_otne) >"$dir/build.log" 2>&1; then
    result=no-build
    note=$(grep -i -m1 error "$dir/build.log" | cut -c1-160)
  else
    timeout "$limit" make -C "$dir" "$test" BUILD=build >"$dir/run.log" 2>&1
    rc=$?
    if [[ $rc -eq 0 ]]; then
      result=survived
      note=
    elif [[ $rc -eq 124 ]]; then
      result=timeout
      note="no verdict after ${limit} s"
    else
      result=killed
      note=$(reason "$dir/run.log")
    fi
  fi
  printf '%s\t%s\t%s\n' "$id" "$result" "$note" >"$dir/result"
  printf '%-4s %-9s %s\n' "$id" "$result" "$note"
  [[ $result == no-build ]] || rm -rf "$dir/build"
}

if [[ ${1:-} == --one ]]; then
  run_one "$2"
  exit 0
fi

# With --collect the rows have already run one by one under make, after their tests passed on
# the unchanged tree, so only the unchanged copy for prove.sh and the verdicts remain.
collect=0
if [[ ${1:-} == --collect ]]; then
  collect=1
  shift
fi

mkdir -p "$out"
ids=("$@")
if [[ ${#ids[@]} -eq 0 ]]; then
  mapfile -t ids < <(tail -n +2 "$table" | cut -f1)
fi

# every test must pass on the unchanged sources first
base=$out/base
copy_tree "$base"
if [[ $collect -eq 0 ]]; then
  baseline_ok=1
  for test in $(tail -n +2 "$table" | cut -f8 | sort -u); do
    if timeout "$limit" make -C "$base" "$test" BUILD=build >"$base/$test.log" 2>&1; then
      echo "base $test passes"
    else
      echo "base $test FAILS, so its mutants have no verdict"
      baseline_ok=0
    fi
  done
  if [[ $baseline_ok -eq 0 ]]; then
    exit 1
  fi

  printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} bash "$0" --one {}
fi

# collect results; every survivor or timeout needs a line in the waiver file
results=$out/results.tsv
printf 'id\tresult\tnote\n' >"$results"
status=0
for id in "${ids[@]}"; do
  if [[ -f $out/$id/result ]]; then
    cat "$out/$id/result" >>"$results"
  else
    echo "$id has no result"
    status=1
  fi
done

waived=0
while IFS=$'\t' read -r id result _; do
  [[ $result == survived || $result == timeout ]] || continue
  verdict=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$waivers" 2>/dev/null)
  case $verdict in
    equivalent) echo "$id $result, proved equivalent" ;;
    waived)
      echo "$id $result, waived"
      waived=$((waived + 1))
      ;;
    *)
      echo "$id $result with no proof or waiver"
      status=1
      ;;
  esac
done < <(tail -n +2 "$results")

if [[ $waived -gt 2 ]]; then
  echo "$waived waivers, at most two are allowed"
  status=1
fi

for result in killed survived timeout no-build; do
  printf '%s %d\n' "$result" "$(tail -n +2 "$results" | cut -f2 | grep -c -x "$result")"
done
exit $status
