#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# run_tests.sh
# Runs top-level tests and sums up the results
# ----------------------------------------------------------------------------

set -u

usage() {
  echo "usage: run_tests.sh run BINARY NAME-SEED SCALE PLUSARGS [MODE]" >&2
  echo "       run_tests.sh summary LOGS LIST BUILD MODE [NAME]" >&2
  echo "       run_tests.sh sweep LOGS LIST BUILD FIRST COUNT NAME..." >&2
  echo "       run_tests.sh BINARY LIST BUILD MODE PLUSARGS" >&2
  exit 2
}

# ----------------------------------------------------------------------------
# One test
# ----------------------------------------------------------------------------

# The log and its exit status go beside the binary, and a failing test still
# exits 0 here, so that make runs the other tests and the summary decides.
run_one() {
  local binary=$1 job=$2 scale=$3 plusargs=$4 mode=${5:-top}
  local name=${job%-*} seed=${job##*-}
  local logs log
  logs=$(dirname "$binary")/logs-$mode
  log=$logs/$name-$seed.log
  mkdir -p "$logs"
  rm -f "$log.status"
  if [ ! -x "$binary" ]; then
    echo "testbench binary $binary was not built" >"$log"
    echo 127 >"$log.status"
    return 0
  fi
  # shellcheck disable=SC2086
  timeout 900 "$binary" +test="$name" +seed="$seed" +scale="$scale" $plusargs >"$log" 2>&1
  echo "$?" >"$log.status"
}

# ----------------------------------------------------------------------------
# Job list
# ----------------------------------------------------------------------------

# Every line must be well formed, and the listed names must equal those the
# binary registers, so that no test is dropped or run unlisted. A sweep runs
# a copy of the binary taken at its start, so it names the tests it sweeps,
# and only those must be both listed and registered.
check_list() {
  local list=$1 binary=$2 build=$3
  shift 3
  local status=0 bad registered listed swept
  bad=$(awk 'NF && $1 !~ /^#/ && (NF < 4 || $2 !~ /^[0-9]+$/ || ($3 != "pass" && $3 != "fail") ||
                                  ($4 != "all" && $4 != "default" && $4 != "minimal")) {
               print FILENAME ":" FNR ": " $0 }' "$list")
  if [ -n "$bad" ]; then
    echo "FAIL $build: lines of $list need name, seed, pass or fail, and all, default or minimal"
    sed 's/^/  /' <<<"$bad"
    status=1
  fi
  if ! registered=$("$binary" +list 2>&1) || [ -z "$registered" ]; then
    echo "FAIL $build: $binary cannot list its tests"
    return 1
  fi
  listed=$(awk 'NF && $1 !~ /^#/ { print $1 }' "$list" | sort -u)
  registered=$(sort -u <<<"$registered")
  if [ "$#" -gt 0 ]; then
    swept=$(printf '%s\n' "$@" | sort -u)
    bad=$(comm -23 <(echo "$swept") <(echo "$listed") | paste -sd ' ')
    [ -z "$bad" ] || { echo "FAIL $build: swept tests missing from $list: $bad"; status=1; }
    bad=$(comm -23 <(echo "$swept") <(echo "$registered") | paste -sd ' ')
    [ -z "$bad" ] || { echo "FAIL $build: swept tests that $binary lacks: $bad"; status=1; }
    return $status
  fi
  bad=$(comm -23 <(echo "$registered") <(echo "$listed") | paste -sd ' ')
  [ -z "$bad" ] || { echo "FAIL $build: tests missing from $list: $bad"; status=1; }
  bad=$(comm -13 <(echo "$registered") <(echo "$listed") | paste -sd ' ')
  [ -z "$bad" ] || { echo "FAIL $build: tests of $list that $binary lacks: $bad"; status=1; }
  return $status
}

# Jobs: name, seed, scale, expectation
list_jobs() {
  local list=$1 build=$2 mode=$3 only=${4:-}
  local name seed expect builds offset
  while read -r name seed expect builds _; do
    case "$name" in '' | \#*) continue ;; esac
    case "$builds" in all | "$build") ;; *) continue ;; esac
    [ -z "$only" ] || [ "$name" = "$only" ] || continue
    if [ "$mode" = soak ]; then
      for offset in 1 2 3; do echo "$name $((seed * 1000 + offset)) 4 $expect"; done
    else
      echo "$name $seed 1 $expect"
    fi
  done <"$list"
}

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

# A known failure must have run to its own FAIL line. A known failure that
# passes fails the run, so that its entry is taken off the list. The exit
# code is 3 when a test ran out of time, which the mutant runs must not count
# as a kill.
summary() {
  local logs=$1 list=$2 build=$3 mode=$4 only=${5:-}
  local passed=0 failed=0 known=0 unexpected=0 timeouts=0 status=0
  local name seed scale expect log code
  check_list "$list" "$(dirname "$logs")/Vlgh_lsu" "$build" || status=1
  while read -r name seed scale expect; do
    log=$logs/$name-$seed.log
    code=$(cat "$log.status" 2>/dev/null || echo 255)
    grep '^MEASURE' "$log" 2>/dev/null | sed "s/^MEASURE /MEASURE $build /"
    if [ "$code" = 0 ] && grep -q "^PASS $name seed $seed\$" "$log"; then
      if [ "$expect" = fail ]; then
        unexpected=$((unexpected + 1))
        status=1
        echo "UNEXPECTED PASS $build $name seed $seed, listed as a known failure in $list"
        continue
      fi
      passed=$((passed + 1))
      echo "PASS $build $name seed $seed"
      continue
    fi
    failed=$((failed + 1))
    if [ "$expect" = fail ] && [ "$code" = 1 ] && grep -q "^FAIL $name seed $seed\$" "$log"; then
      known=$((known + 1))
      echo "KNOWN FAIL $build $name seed $seed (log $log)"
    else
      status=1
      case $code in 124 | 137) timeouts=$((timeouts + 1)) ;; esac
      echo "FAIL $build $name seed $seed, exit $code (log $log)"
    fi
    grep -E '^  (FAIL|exception)' "$log" | head -8 | sed 's/^/  /'
  done < <(list_jobs "$list" "$build" "$mode" "$only")
  [ $((passed + failed + unexpected)) -gt 0 ] || { echo "FAIL $build: no test ran"; status=1; }
  echo "$build: $passed passed, $failed failed"
  [ "$known" -gt 0 ] && echo "$build: $known of the failures are known failures in $list"
  [ "$unexpected" -gt 0 ] && echo "$build: $unexpected known failures of $list passed"
  [ "$timeouts" -gt 0 ] && { echo "$build: $timeouts of the failures ran out of time or were killed"; status=3; }
  return $status
}

# ----------------------------------------------------------------------------
# Seed sweep
# ----------------------------------------------------------------------------

# A failing seed counts as known only where the list marks that test and seed
# as a known failure of this build
known_failure() {
  local list=$1 build=$2 name=$3 seed=$4
  awk -v name="$name" -v seed="$seed" -v build="$build" \
    '$1 == name && $2 == seed && $3 == "fail" && ($4 == "all" || $4 == build) { found = 1 }
     END { exit !found }' "$list"
}

sweep() {
  local logs=$1 list=$2 build=$3 first=$4 count=$5
  shift 5
  local status=0 name seed log code passed failed known missing seeds unexpected
  if [ "$count" -lt 1 ] || [ "$#" -eq 0 ]; then
    echo "FAIL $build: the sweep has no seeds or no tests"
    return 1
  fi
  check_list "$list" "$(dirname "$logs")/Vlgh_lsu" "$build" "$@" || status=1
  for name in "$@"; do
    passed=0 failed=0 known=0 missing=0 seeds="" unexpected=""
    for ((seed = first; seed < first + count; seed++)); do
      log=$logs/$name-$seed.log
      if [ ! -f "$log.status" ]; then
        missing=$((missing + 1))
        continue
      fi
      code=$(cat "$log.status")
      if [ "$code" = 0 ] && grep -q "^PASS $name seed $seed\$" "$log"; then
        if known_failure "$list" "$build" "$name" "$seed"; then
          status=1
          unexpected="$unexpected $seed"
          continue
        fi
        passed=$((passed + 1))
        continue
      fi
      failed=$((failed + 1))
      if [ "$code" = 1 ] && grep -q "^FAIL $name seed $seed\$" "$log" &&
         known_failure "$list" "$build" "$name" "$seed"; then
        known=$((known + 1))
        seeds="$seeds $seed(known)"
      else
        status=1
        seeds="$seeds $seed"
        [ "$code" -ge 124 ] && seeds="$seeds(exit $code)"
      fi
    done
    printf 'REGRESS %-8s %-16s %4d passed %4d failed %4d not run' \
      "$build" "$name" "$passed" "$failed" "$missing"
    [ "$known" -gt 0 ] && printf ', %d known' "$known"
    [ -n "$seeds" ] && printf ', failing seeds%s' "$seeds"
    [ -n "$unexpected" ] && printf ', known failures that passed%s' "$unexpected"
    printf '\n'
    [ "$missing" -eq 0 ] || status=1
  done
  return $status
}

# ----------------------------------------------------------------------------
# Commands
# ----------------------------------------------------------------------------

# Bash reads a script while it runs it. The commands run from main, and the
# line that calls it also exits, so that an edit of this file during a long
# sweep cannot change the jobs still running.
main() {
  case ${1:-} in
    run)
      [ "$#" -eq 5 ] || [ "$#" -eq 6 ] || usage
      run_one "$2" "$3" "$4" "$5" "${6:-top}"
      ;;
    sweep)
      [ "$#" -ge 7 ] || usage
      shift
      sweep "$@"
      ;;
    summary)
      [ "$#" -ge 5 ] || usage
      summary "$2" "$3" "$4" "$5" "${6:-}"
      ;;
    *)
      # Every listed test of one build, spread over the cores
      [ "$#" -eq 5 ] || usage
      list=$2 build=$3
      export BINARY=$1 MODE=$4 PLUSARGS=$5
      export -f run_one
      list_jobs "$list" "$build" "$MODE" |
        awk '{ print $1 "-" $2, $3 }' |
        xargs -P "${TEST_JOBS:-$(nproc)}" -L 1 bash -c 'run_one "$BINARY" "$0" "$1" "$PLUSARGS" "$MODE"'
      summary "$(dirname "$BINARY")/logs-$MODE" "$list" "$build" "$MODE"
      ;;
  esac
}

main "$@"; exit
