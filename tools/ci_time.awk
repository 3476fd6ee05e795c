# Sums the recipe lines of tools/ci_time.sh by kind. Lines that start a sub-make and the lines run
# inside a mutant's copy are left out, because the sub-make's lines and the row's own line count them.
BEGIN { FS = "|" }
$3 ~ /(^|[ ;&(])make / || $2 ~ /\/build\/mutants\// { next }
{
  split($1, field, " ")
  seconds = field[1] + field[2]
  command = $3
  kind = "other: Python, model library, report, shell"
  if (command ~ /verible|verilator --lint|slang --quiet/) kind = "lint"
  else if (command ~ /gatesyn lint/) kind = "elab"
  else if (command ~ /poppy sim .*--top tb_otne/ && command ~ /--two-state/) kind = "top-level runs, random start"
  else if (command ~ /poppy sim .*--top tb_otne/) kind = "top-level runs, X start"
  else if (command ~ /poppy/) kind = "unit, RAM and proof twin runs"
  else if (command ~ /build\/cov\/obj\/tb\/sim /) kind = "coverage runs, top-level"
  else if (command ~ /build\/cov\/obj\/[a-z_]+\/sim /) kind = "coverage runs, unit"
  else if (command ~ /verilator --cc/) kind = "coverage verilation"
  else if ($2 ~ /\/build\/cov\/obj\/tb$/) kind = "coverage compile, top-level bench"
  else if ($2 ~ /\/build\/cov\//) kind = "coverage compile, unit benches and runtime"
  else if (command ~ /sby /) kind = "formal"
  else if (command ~ /dv\/mutants\/run.sh/) kind = "mutant rows, each with its test on the copy"
  total[kind] += seconds
  count[kind]++
  sum += seconds
}
END {
  printf "processor %.1f min (user %.0f s, system %.0f s), wall %.1f min\n", (user + sys) / 60, user, sys, wall / 60
  for (kind in total) printf "%7.1f min %6d lines  %s\n", total[kind] / 60, count[kind], kind
  printf "%7.1f min in all recipe lines\n", sum / 60
}
