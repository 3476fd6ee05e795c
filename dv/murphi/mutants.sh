#!/bin/bash
# Build each model of mutants.txt with its rule switches turned and check that the checker reports
# the expected violation, so that every property named there can fail.
# usage: mutants.sh OUTDIR THREADS

set -u
out=$1
threads=$2
here=$(dirname "$0")
mkdir -p "$out"

bad=0
n=0
while IFS='|' read -r model consts expect; do
  case "$model" in '#'*|'') continue ;; esac
  model=$(echo "$model" | xargs)
  expect=$(echo "$expect" | sed 's/^ *//; s/ *$//')
  n=$((n + 1))
  name="${model}_mut$n"
  cp "$here/$model.m" "$out/$name.m"

  # each "NAME: value;" replaces the constant of that name
  IFS=';' read -ra pairs <<< "$consts"
  for p in "${pairs[@]}"; do
    p=$(echo "$p" | xargs)
    [ -z "$p" ] && continue
    key=${p%%:*}
    grep -q "^  $key: " "$out/$name.m" || { echo "FAIL $name: no constant $key"; bad=1; continue 2; }
    sed -i "s/^  $key: [a-z0-9]*;/  $p;/" "$out/$name.m"
  done

  rumur "$out/$name.m" --threads "$threads" --deadlock-detection off --output "$out/$name.c" > /dev/null &&
    ${CC:-cc} -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread || { echo "FAIL $name: build"; bad=1; continue; }
  "$out/$name" > "$out/$name.log" 2>&1
  rc=$?
  if [ $rc -ne 0 ] && grep -A2 'error trace for' "$out/$name.log" | grep -qF "$expect"; then
    echo "PASS $name ($consts) fails as expected: $expect"
  else
    echo "FAIL $name ($consts) did not report: $expect (exit $rc, see $out/$name.log)"
    bad=1
  fi
done < "$here/mutants.txt"

[ $n -gt 0 ] || { echo "FAIL no mutants read"; exit 1; }
exit $bad
