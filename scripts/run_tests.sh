#!/usr/bin/env bash
# Runs the tests of every tb/<bench>/tests.list: builds each bench once, runs the selected tests in parallel,
# prints one line per test and closes with "N passed, N failed". TESTS and BENCH (names,
# space-separated) narrow the selection; TEST_TIMEOUT is the limit per test in seconds.
# COVERAGE=1 runs the sim tests that are not marked xfail on coverage builds (build/cov/), each
# writing build/cov/data/<name>.dat; JOBS sets the parallel jobs (default: the core count).
set -uo pipefail
cd "$(dirname "$0")/.."
export COVERAGE=${COVERAGE:-0} TIMEOUT=${TEST_TIMEOUT:-300}
export BUILD=build/sim
[[ $COVERAGE == 1 ]] && BUILD=build/cov
export LOGS=$BUILD/logs
jobs=${JOBS:-$(nproc 2>/dev/null || echo 2)}

die() { echo "run_tests: $*" >&2; exit 2; }
for tool in make timeout xargs; do command -v "$tool" >/dev/null || die "$tool not found on PATH"; done
shopt -s nullglob
lists=(tb/*/tests.list)
[[ ${#lists[@]} -gt 0 ]] || die "no tb/<bench>/tests.list found"

# Selection, from every bench's list. A line:
#   [xfail] sim <name> <bench> <seed> [plusargs...] | [xfail] py <name> <script> [args...]
selected=() names=" " benches=" "
while IFS=$'\t' read -r list lineno line; do
  read -ra words <<<"$line"
  [[ ${#words[@]} == 0 || ${words[0]} == \#* ]] && continue
  [[ ${words[0]} == xfail ]] && words=("${words[@]:1}")
  case "${words[0]:-}" in
    sim) [[ ${#words[@]} -ge 4 && ${words[3]} =~ ^[0-9]+$ ]] || die "$list:$lineno: malformed sim line" ;;
    py) [[ ${#words[@]} -ge 3 ]] || die "$list:$lineno: malformed py line" ;;
    *) die "$list:$lineno: unknown kind '${words[0]:-}'" ;;
  esac
  name=${words[1]} bench=""
  [[ ${words[0]} == sim ]] && bench=${words[2]}
  [[ $names == *" $name "* ]] && die "$list:$lineno: duplicate test name $name"
  names+="$name " benches+="$bench "
  [[ -n ${TESTS:-} && " $TESTS " != *" $name "* ]] && continue
  [[ -n ${BENCH:-} && " $BENCH " != *" $bench "* ]] && continue
  [[ $COVERAGE == 1 && ( ${words[0]} == py || $line =~ ^[[:space:]]*xfail ) ]] && continue
  selected+=("$line")
done < <(awk -v OFS='\t' '{ print FILENAME, FNR, $0 }' "${lists[@]}")
for name in ${TESTS:-}; do [[ $names == *" $name "* ]] || die "no test named $name in tb/*/tests.list"; done
for bench in ${BENCH:-}; do [[ $benches == *" $bench "* ]] || die "no bench named $bench in tb/*/tests.list"; done
[[ ${#selected[@]} -gt 0 ]] || die "no test selected"

# Build each bench of the selection once, in parallel.
mkdir -p "$LOGS"
[[ $COVERAGE == 1 ]] && mkdir -p "$BUILD/data"
targets=$(printf '%s\n' "${selected[@]}" | awk -v kind="${BUILD#build/}" '{ if ($1 == "xfail") $1 = ""; $0 = $0 }
  $1 == "sim" { print kind "-build-" $3 }' | sort -u)
build_failed=0
if [[ -n $targets ]]; then
  # shellcheck disable=SC2086
  make --no-print-directory -k -j "$jobs" $targets || build_failed=1
fi

# One test; $1 is its line. Leaves the output in <name>.log and the verdict in <name>.result.
run_one() {
  local -a words cmd
  read -ra words <<<"$1"
  [[ ${words[0]} == xfail ]] && words=("${words[@]:1}")
  local name=${words[1]} result=pass rc
  local log=$LOGS/$name.log
  if [[ ${words[0]} == sim ]]; then
    local seed=${words[3]}
    cmd=("$BUILD/${words[2]}/Vtb_${words[2]}" "+seed=$seed" "+verilator+seed+$seed"
      "+verilator+rand+reset+2" "${words[@]:4}")
    if [[ $COVERAGE == 1 ]]; then
      rm -f "$BUILD/data/$name.dat"
      cmd+=("+verilator+coverage+file+$BUILD/data/$name.dat")
    fi
  else
    cmd=(build/venv/bin/python "${words[2]}" "${words[@]:3}")
  fi
  if [[ ! -x ${cmd[0]} ]]; then
    result="${cmd[0]} missing"
    [[ ${words[0]} == py ]] && result="build/venv missing (make venv)"
    echo "$result" >"$log"
  else
    timeout -k 10 "$TIMEOUT" "${cmd[@]}" >"$log" 2>&1
    rc=$?
    if [[ $rc == 124 || $rc == 137 ]]; then
      result="timeout after ${TIMEOUT} s"
    elif [[ $rc != 0 ]]; then
      result="exit $rc"
    elif [[ ${words[0]} == sim ]] && ! grep -qx 'TEST PASSED' "$log"; then
      result="no TEST PASSED line"
    fi
  fi
  echo "$result" >"$LOGS/$name.result"
}
export -f run_one
for line in "${selected[@]}"; do
  read -ra words <<<"$line"
  [[ ${words[0]} == xfail ]] && words=("${words[@]:1}")
  rm -f "$LOGS/${words[1]}.result"
done
printf '%s\n' "${selected[@]}" | xargs -d '\n' -P "$jobs" -I{} bash -c 'run_one "$1"' _ {}

passed=0 failed=0 known=0
for line in "${selected[@]}"; do
  read -ra words <<<"$line"
  xfail=0
  [[ ${words[0]} == xfail ]] && xfail=1 && words=("${words[@]:1}")
  name=${words[1]}
  result=$(cat "$LOGS/$name.result" 2>/dev/null || echo "not run")
  if [[ $result == pass && $xfail == 1 ]]; then
    echo "XPASS $name (marked xfail, passes)"
    passed=$((passed + 1))
  elif [[ $result == pass ]]; then
    echo "PASS  $name"
    passed=$((passed + 1))
  elif [[ $xfail == 1 ]]; then
    echo "XFAIL $name ($result; known failing, log $LOGS/$name.log)"
    known=$((known + 1))
  else
    echo "FAIL  $name ($result; log $LOGS/$name.log)"
    failed=$((failed + 1))
  fi
done
[[ $known -gt 0 ]] && echo "$known known failing (xfail, not counted as failed)"
[[ $build_failed == 1 ]] && echo "a bench build failed"
echo "$passed passed, $failed failed"
[[ $failed == 0 && $build_failed == 0 ]]
