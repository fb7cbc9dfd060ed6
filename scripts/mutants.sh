#!/usr/bin/env bash
# Runs the deliberate RTL faults of tests/mutants/mutants.tsv. Each fault goes into its own copy
# of the tree (build/mutants/<id>/), never into the tree itself; the copy builds the bench of
# the named test and runs that test, which must fail. A wall-clock time-out or a build error is
# not a kill. A row whose test is "eqy <file>" is shown equivalent by that eqy script instead.
set -uo pipefail
cd "$(dirname "$0")/.."
table=${MUTANTS_TABLE:-tests/mutants/mutants.tsv}
out=build/mutants
parallel=${MUTANT_JOBS:-4}
export TEST_TIMEOUT=${TEST_TIMEOUT:-300} NPROC=${NPROC:-2} JOBS=1
die() { echo "mutants: $*" >&2; exit 1; }
[[ -f $table ]] || die "no $table"
start=$(date +%s)
rm -rf "$out"
mkdir -p "$out"

# A copy of the tracked files of the working tree.
copy_tree() {
  mkdir -p "$1"
  git ls-files -z --cached --others --exclude-standard | xargs -0 cp --parents -t "$1" || return 1
}
export -f copy_tree

# One row: id, unit file, line, class, old text, new text, test, waiver. Leaves the verdict in
# build/mutants/<id>.verdict.
run_mutant() {
  local id file line class old new test waiver
  IFS=$'\t' read -r id file line class old new test waiver <<<"$1"
  local dir=build/mutants/$id verdict
  copy_tree "$dir" || { echo "error: copy failed" >"$dir.verdict"; return; }
  local text
  text=$(sed -n "${line}p" "$dir/$file")
  if [[ $text != *"$old"* ]]; then
    echo "MISMATCH: line $line of $file does not hold the old text" >"$dir.verdict"
    return
  fi
  OLD=$old NEW=$new LINE=$line perl -i -pe \
    'if ($. == $ENV{LINE}) { s/\Q$ENV{OLD}\E/$ENV{NEW}/ or die "no match\n" }' "$dir/$file"
  cmp -s "$file" "$dir/$file" && { echo "error: the fault changed nothing" >"$dir.verdict"; return; }
  if [[ $test == eqy\ * ]]; then
    local script=${test#eqy }
    if (cd "$dir" && eqy -f "$script" -d build/eqy >eqy.log 2>&1); then
      verdict="equivalent (eqy)"
    else
      verdict="error: eqy found no equivalence (log $dir/eqy.log)"
    fi
  else
    (cd "$dir" && TESTS=$test scripts/run_tests.sh >run.log 2>&1)
    local result
    result=$(cat "$dir/build/sim/logs/$test.result" 2>/dev/null || echo "no result")
    case $result in
      pass) verdict="SURVIVED" ;;
      timeout*) verdict="error: $result (not a kill)" ;;
      "no result" | *missing*) verdict="error: build failed (not a kill; log $dir/run.log)" ;;
      *) verdict="killed ($result)" ;;
    esac
  fi
  echo "$verdict" >"$dir.verdict"
}
export -f run_mutant

rows=$(grep -v '^#' "$table" | grep -v '^[[:space:]]*$' | tail -n +2)
[[ -n $rows ]] || die "no faults in $table"
while IFS=$'\t' read -r id file line class old new test waiver; do
  [[ -n $id && -f $file && $line =~ ^[0-9]+$ && -n $old && -n $test ]] ||
    die "malformed row: $id $file $line"
done <<<"$rows"
count=$(wc -l <<<"$rows")
waivers=$(awk -F'\t' '$8 != ""' <<<"$rows" | wc -l)
[[ $waivers -le 2 ]] || die "$waivers waivers; at most two"

# The named tests first pass on an unchanged copy, so that a failure under a fault means
# something.
tests=$(awk -F'\t' '$7 !~ /^eqy / { print $7 }' <<<"$rows" | sort -u | xargs)
echo "mutants: $count faults, $parallel at a time; baseline: $(wc -w <<<"$tests") tests unchanged"
copy_tree "$out/baseline" || die "copy failed"
(cd "$out/baseline" && JOBS=$parallel NPROC=$((2 * parallel)) TESTS=$tests \
  scripts/run_tests.sh >run.log 2>&1) || { grep -E '^FAIL|FAILED' "$out/baseline/run.log";
  die "a named test fails without any fault (log $out/baseline/run.log)"; }

printf '%s\n' "$rows" | xargs -d '\n' -P "$parallel" -I{} bash -c 'run_mutant "$1"' _ {}

status=0 killed=0
while IFS=$'\t' read -r id file line class old new test waiver; do
  verdict=$(cat "$out/$id.verdict" 2>/dev/null || echo "error: not run")
  if [[ $verdict == killed* || $verdict == equivalent* ]]; then
    killed=$((killed + 1))
  elif [[ $verdict == SURVIVED && -n $waiver ]]; then
    verdict="survived, waived: $waiver"
  else
    status=1
  fi
  printf '%-4s %-32s %5s  %-28s %s\n' "$id" "$file" "$line" "$test" "$verdict"
done <<<"$rows"
echo "mutants: $killed of $count killed or shown equivalent;" \
  "$(( ($(date +%s) - start) / 60 )) min $(( ($(date +%s) - start) % 60 )) s"
[[ $status == 0 ]] || echo "mutants: FAILED (a fault survived unwaived, or an error)"
exit $status
