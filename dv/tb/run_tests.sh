#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# run_tests.sh
# Runs the listed top-level tests and sums up the results
# ----------------------------------------------------------------------------

set -u
binary=$1
list=$2
build=$3
mode=$4
plusargs=$5
logs=$(dirname "$binary")/logs-$mode
mkdir -p "$logs"

if [ ! -x "$binary" ]; then
  echo "FAIL $build: testbench binary $binary was not built"
  echo "$build: 0 passed, 1 failed"
  exit 1
fi

# Jobs: name, seed, scale, expectation
jobs=()
while read -r name seed expect builds _; do
  case "$name" in ''|\#*) continue ;; esac
  case "$builds" in all|"$build") ;; *) continue ;; esac
  if [ "$mode" = soak ]; then
    for offset in 1 2 3; do jobs+=("$name $((seed * 1000 + offset)) 4 $expect"); done
  else
    jobs+=("$name $seed 1 $expect")
  fi
done < "$list"

run_one() {
  read -r name seed scale expect <<< "$1"
  log=$LOGS/$name-$seed.log
  timeout 900 "$BINARY" +test="$name" +seed="$seed" +scale="$scale" $PLUSARGS > "$log" 2>&1
  echo "$?" > "$log.status"
}
export -f run_one
export BINARY=$binary LOGS=$logs PLUSARGS=$plusargs
printf '%s\n' "${jobs[@]}" | xargs -P 2 -I{} bash -c 'run_one "$@"' _ {}

# Summary
passed=0
failed=0
known=0
status=0
for job in "${jobs[@]}"; do
  read -r name seed scale expect <<< "$job"
  log=$logs/$name-$seed.log
  code=$(cat "$log.status" 2>/dev/null || echo 255)
  grep '^MEASURE' "$log" 2>/dev/null | sed "s/^MEASURE /MEASURE $build /"
  if [ "$code" = 0 ] && grep -q "^PASS $name" "$log"; then
    passed=$((passed + 1))
    [ "$expect" = fail ] && echo "UNEXPECTED PASS $build $name seed $seed"
    echo "PASS $build $name seed $seed"
    continue
  fi
  failed=$((failed + 1))
  if [ "$expect" = fail ] && [ "$code" -lt 124 ]; then
    known=$((known + 1))
    echo "KNOWN FAIL $build $name seed $seed (log $log)"
  else
    status=1
    echo "FAIL $build $name seed $seed, exit $code (log $log)"
  fi
  grep -E '^  (FAIL|exception)' "$log" | head -8 | sed 's/^/  /'
done
echo "$build: $passed passed, $failed failed"
[ "$known" -gt 0 ] && echo "$build: $known of the failures are known failures in $list"
exit $status
