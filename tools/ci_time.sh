#!/usr/bin/env bash
# Processor and wall time of .ci/run on a clean clone of HEAD, with an empty HOME, and the
# processor time of every recipe line, summed by kind (tools/ci_time.awk).
#   tools/ci_time.sh [CPU_LIST]     e.g. tools/ci_time.sh 0,1 for a run on two cores
set -euo pipefail
root=$(git -C "$(dirname "$0")/.." rev-parse --show-toplevel)
work=$(mktemp -d /tmp/kd-ci-time.XXXXXX)
git clone -q "$root" "$work/tree"

# every recipe line runs through this shell, which appends its user, system and wall seconds
cat > "$work/shell" <<'SHELL'
#!/bin/bash
line="${@: -1}"
line="${line//$'\n'/ }"
exec /usr/bin/time -a -o "$KD_CI_TIME_LOG" -f "%U %S %e %x|$PWD|${line:0:240}" /bin/bash "$@"
SHELL
chmod +x "$work/shell"

pin=()
[ $# -gt 0 ] && pin=(taskset -c "$1")
cd "$work/tree"
rc=0
env -i PATH="$PATH" HOME= TERM=dumb KD_CI_TIME_LOG="$work/recipes.log" MAKEFLAGS="SHELL=$work/shell" \
  "${pin[@]}" /usr/bin/time -o "$work/total" -f "%U %S %e" .ci/run > "$work/ci.log" 2>&1 || rc=$?

read -r user system wall < <(tail -n 1 "$work/total")
echo "commit $(git rev-parse --short HEAD), .ci/run exit $rc, log $work/ci.log"
awk -v user="$user" -v sys="$system" -v wall="$wall" -f "$root/tools/ci_time.awk" "$work/recipes.log"
exit $rc
