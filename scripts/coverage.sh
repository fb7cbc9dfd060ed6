#!/usr/bin/env bash
# Coverage of the RTL: runs every sim test not marked xfail on coverage builds, merges the data
# with verilator_coverage, prints line and branch figures per rtl/ file and for the design, and
# checks the test plan's cover points. Fails under COV_MIN percent or on a cover point not hit.
set -uo pipefail
cd "$(dirname "$0")/.."
min=${COV_MIN:-90}
out=build/cov
plan=doc/verification.rst
exclusions=tb/cov/exclusions.txt
die() { echo "coverage: $*" >&2; exit 1; }
start=$(date +%s)
rm -rf "$out/logs" "$out/data"
mkdir -p "$out"

echo "coverage: $(date -u '+%Y-%m-%d %H:%M UTC'), every sim test not marked xfail"
# Coverage builds run at -O0 with their counters, slower than make test's builds (on a loaded
# machine seven tests ran past make test's 300 s there), so each test gets a longer limit.
COVERAGE=1 TEST_TIMEOUT=${COV_TEST_TIMEOUT:-1200} scripts/run_tests.sh >"$out/tests.log" 2>&1
tests_rc=$?
grep -E '^(FAIL|XPASS)|passed, .* failed|build .*FAILED|run_tests:' "$out/tests.log"

# Data of the tests that passed; a test without its data file fails the check.
files=()
for result in "$out"/logs/*.result; do
  name=$(basename "$result" .result)
  [[ $(cat "$result") == pass ]] || continue
  [[ -s $out/data/$name.dat ]] || die "test $name passed but wrote no $out/data/$name.dat"
  files+=("$out/data/$name.dat")
done
[[ ${#files[@]} -gt 0 ]] || die "no coverage data"
verilator_coverage --write "$out/merged.dat" "${files[@]}" || die "verilator_coverage --write failed"

# Exclusions: "<file> | <anchor: text on exactly one line> | <target text> | <reason>"; the
# excluded line is the first one at or after the anchor that holds the target text.
excluded=" "
while IFS='|' read -r file anchor target reason; do
  [[ -z ${file// /} || $file == \#* ]] && continue
  file=$(xargs <<<"$file") anchor=$(sed 's/^ *//; s/ *$//' <<<"$anchor")
  target=$(sed 's/^ *//; s/ *$//' <<<"$target")
  [[ -f $file && -n $target && -n ${reason// /} ]] || die "$exclusions: malformed entry for $file"
  at=$(grep -nF -- "$anchor" "$file" | cut -d: -f1)
  [[ $(wc -w <<<"$at") == 1 ]] || die "$exclusions: '$anchor' is on $(wc -w <<<"$at") lines of $file, not one"
  line=$(tail -n +"$at" "$file" | grep -nF -m1 -- "$target" | cut -d: -f1)
  [[ -n $line ]] || die "$exclusions: no '$target' after '$anchor' in $file"
  excluded+="$file:$((at + line - 1)) "
done <"$exclusions"

# RTL line and branch points, merged over instances and parameter sets (the hierarchy field
# and the page name's parameter suffix dropped), without the
# excluded lines; cover points (user points) of the benches' checkers by label, summed.
rm -f "$out/cover_points.txt" "$out/rtl_points.dat"
awk -v excluded="$excluded" -v rtl="$out/rtl_points.dat" -v user="$out/cover_points.txt" '
  /^C / {
    key = $0; sub(/^C \047/, "", key); count = key; sub(/\047 [0-9]+$/, "", key)
    sub(/.*\047 /, "", count)
    n = split(key, parts, "\001"); delete field
    for (i = 2; i <= n; i++) { split(parts[i], kv, "\002"); field[kv[1]] = kv[2] }
    if (field["t"] == "user") {
      hits[field["o"]] += count; next
    }
    if (field["t"] != "line" && field["t"] != "branch") next
    if (field["f"] !~ /^rtl\// || field["f"] ~ /^rtl\/sim\//) next
    if (index(excluded, " " field["f"] ":" field["l"] " ")) next
    line = $0; gsub(/\001h\002[^\001\047]*/, "", line)
    gsub(/__[^\001\047]*/, "", line); print line > rtl
  }
  END { for (name in hits) print name, hits[name] > user }' "$out/merged.dat"
touch "$out/cover_points.txt"
sort -o "$out/cover_points.txt" "$out/cover_points.txt"
{ echo "# SystemC::Coverage-3"; cat "$out/rtl_points.dat"; } >"$out/rtl_points.in"
verilator_coverage --write "$out/rtl.dat" "$out/rtl_points.in" || die "verilator_coverage merge of the RTL points failed"
rm -f "$out/rtl_points.dat" "$out/rtl_points.in"
summary=$(verilator_coverage --report summary "$out/rtl.dat") || die "verilator_coverage --report failed"
rm -rf "$out/annotate"
verilator_coverage --annotate "$out/annotate" "$out/rtl.dat" >/dev/null || die "annotation failed"

# Per-file figures and the uncovered points; the totals must agree with verilator_coverage's.
status=0
awk -v min="$min" -v summary="$summary" -v uncovered="$out/uncovered.txt" '
  function pct(hit, all) { return all ? 100 * hit / all : 100 }
  /^C / {
    key = $0; count = $NF; sub(/\047 [0-9]+$/, "", key); n = split(key, parts, "\001")
    delete field
    for (i = 2; i <= n; i++) { split(parts[i], kv, "\002"); field[kv[1]] = kv[2] }
    f = field["f"]; t = field["t"]; files[f] = 1
    all[f, t]++; total[t]++
    if (count > 0) { hit[f, t]++; thit[t]++ }
    else print f ":" field["l"], t, field["o"] > uncovered
  }
  END {
    printf "%-30s %18s %18s\n", "unit", "lines", "branches"
    for (f in files) {
      printf "%-30s %6.1f%% %5d/%-5d %6.1f%% %5d/%-5d\n", f, pct(hit[f, "line"], all[f, "line"]),
        hit[f, "line"], all[f, "line"], pct(hit[f, "branch"], all[f, "branch"]),
        hit[f, "branch"], all[f, "branch"] | "sort"
    }
    close("sort")
    printf "%-30s %6.1f%% %5d/%-5d %6.1f%% %5d/%-5d\n", "design", pct(thit["line"], total["line"]),
      thit["line"], total["line"], pct(thit["branch"], total["branch"]), thit["branch"],
      total["branch"]
    for (t in total) {
      if (summary !~ t " *: [0-9.]+% \\( *" thit[t] + 0 "/ *" total[t] "\\)") {
        print "coverage: the " t " count disagrees with verilator_coverage" > "/dev/stderr"; exit 2
      }
    }
    if (pct(thit["line"], total["line"]) < min || pct(thit["branch"], total["branch"]) < min) exit 1
  }' "$out/rtl.dat" || status=$?
[[ $status == 2 ]] && exit 1
[[ $status == 1 ]] && echo "coverage: the design is under $min % of lines or branches"

# Cover points: every name in the plan's table is a bound checker's label and was hit; every
# label in the data is in the plan.
plan_names=$(grep -o '``cov_[a-z0-9_]*``' "$plan" | tr -d '`' | sort -u)
[[ -n $plan_names ]] || die "no cover point names (\`\`cov_...\`\`) in the cover points table of $plan"
data_names=$(awk '{ print $1 }' "$out/cover_points.txt")
missing=$(comm -23 <(echo "$plan_names") <(echo "$data_names"))
unplanned=$(comm -13 <(echo "$plan_names") <(echo "$data_names"))
never=$(awk '$2 == 0 { print $1 }' "$out/cover_points.txt")
planned=$(wc -w <<<"$plan_names")
echo "cover points: $((planned - $(wc -w <<<"$missing") - $(wc -w <<<"$never"))) of $planned hit"
[[ -n $missing ]] && echo "cover points in the plan with no checker:" $missing && status=1
[[ -n $unplanned ]] && echo "cover points not in the plan:" $unplanned && status=1
[[ -n $never ]] && echo "cover points never hit:" $never && status=1
[[ $tests_rc == 0 ]] || { echo "coverage: a test or build failed ($out/tests.log)"; status=1; }
echo "coverage: $(( ($(date +%s) - start) / 60 )) min $(( ($(date +%s) - start) % 60 )) s;" \
  "uncovered points in $out/uncovered.txt, annotated sources in $out/annotate/"
[[ $status == 0 ]]
