#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# run.sh
# Apply each mutant to a copy and run its test
# ----------------------------------------------------------------------------
set -euo pipefail
export LC_ALL=C

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
enabled=$root/dv/mutants/enabled.txt
out=${MUTANT_BUILD:-$root/build/mutants}
all=0
parallel=${MUTANT_JOBS:-1}

usage() {
  echo "usage: run.sh [-a] [-j jobs] [-t table] [-e enabled] [id]..." >&2
  exit 2
}

while getopts aj:t:e: option; do
  case $option in
    a) all=1 ;;
    j) parallel=$OPTARG ;;
    t) table=$(realpath -m "$OPTARG") ;;
    e) enabled=$(realpath -m "$OPTARG") ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))

# The nested builds share the job server of a calling make but take none of
# its other flags or variables, which name the tree it was called in
jobserver=$(tr ' ' '\n' <<<"${MAKEFLAGS:-}" | grep -E '^(-j[0-9]*|--jobserver-auth=.*)$' | tr '\n' ' ' || true)
unset MAKEFLAGS MFLAGS MAKELEVEL
[ -z "$jobserver" ] || export MAKEFLAGS="$jobserver"

fail() {
  echo "run.sh: $*" >&2
  exit 1
}

[ -f "$table" ] || fail "no table $table"
head -1 "$table" | grep -q '^# Deliberate test bugs' || fail "$table lacks its header line"

# Rows are drawn blind, so only committed rows may run. The status column is
# written after the runs, so it alone may differ from the committed table.
if [ "$table" = "$root/dv/mutants/mutants.tsv" ]; then
  committed=$(git -C "$root" show HEAD:dv/mutants/mutants.tsv 2>/dev/null) || fail "commit the table before any run"
  uncommitted=$(awk -F'\t' 'NR == FNR { if ($1 != "id") rows[$1 FS $2 FS $3 FS $4 FS $5 FS $6 FS $7 FS $8]; next }
    !/^#/ && $1 != "id" && !(($1 FS $2 FS $3 FS $4 FS $5 FS $6 FS $7 FS $8) in rows) { print $1 }' \
    <(grep -v '^#' <<<"$committed") "$table" | tr '\n' ' ')
  [ -z "$uncommitted" ] || fail "commit the table before any run, rows differ: $uncommitted"
fi

# ----------------------------------------------------------------------------
# Table checks
# ----------------------------------------------------------------------------

rows=$(awk -F'\t' '!/^#/ && $1 != "id"' "$table")
[ -n "$rows" ] || fail "the table has no rows"

bad=$(awk -F'\t' 'NF != 9 { print $1 }' <<<"$rows")
[ -z "$bad" ] || fail "rows without nine fields: $bad"

waived=$(awk -F'\t' '$9 ~ /^waived/' <<<"$rows" | wc -l)
[ "$waived" -le 2 ] || fail "$waived rows are waived, at most 2 may be"
bad=$(awk -F'\t' '$9 ~ /^waived/ && $9 !~ /^waived [^ ]/ { print $1 }' <<<"$rows")
[ -z "$bad" ] || fail "waivers without a reason: $bad"
bad=$(awk -F'\t' '$9 !~ /^(open|killed|survived|waived .+|equivalent eqy [^ ]+)$/ { print $1 }' <<<"$rows")
[ -z "$bad" ] || fail "unknown status: $bad"
while read -r id proof; do
  [ -f "$root/$proof" ] || fail "$id names $proof, which does not exist"
done < <(awk -F'\t' '$9 ~ /^equivalent/ { split($9, word, " "); print $1, word[3] }' <<<"$rows")

# ----------------------------------------------------------------------------
# Selection
# ----------------------------------------------------------------------------

if [ "$#" -gt 0 ]; then
  unknown=$(for id in "$@"; do
    awk -F'\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' <<<"$rows" || echo "$id"
  done | tr '\n' ' ')
  [ -z "$unknown" ] || fail "ids not in $table: $unknown"
  selected=$(awk -F'\t' -v ids=" $* " 'index(ids, " " $1 " ")' <<<"$rows")
elif [ "$all" -eq 1 ]; then
  selected=$rows
else
  [ -f "$enabled" ] || fail "no list of enabled units $enabled"
  units=$(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' "$enabled" | tr -s ' \t\n' ' ')
  selected=$(awk -F'\t' -v units=" $units " 'index(units, " " $6 " ")' <<<"$rows")
  left=$(awk -F'\t' -v units=" $units " '!index(units, " " $6 " ")' <<<"$rows" | wc -l)
  echo "mutants: left out $left rows of units not in $enabled"
fi
[ -n "$selected" ] || fail "no mutants selected"

# ----------------------------------------------------------------------------
# Copies and builds
# ----------------------------------------------------------------------------

# Verilator creates only the last level of its --Mdir, so build/ is made here
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1/build"
  cp -a "$root/rtl" "$root/dv" "$root/syn" "$root/Makefile" "$1/"
}

# A unit test runs from its own makefile, so another unit's makefile cannot
# break it. A row of a unit without a unit test names one top-level test
# (top:name), which runs on the default build alone.
makefile_of() {
  local unit_mk=dv/unit/${1#unit-}/unit.mk
  if [[ $1 == unit-* && -f $root/$unit_mk ]]; then
    echo "$unit_mk"
  else
    echo Makefile
  fi
}

# The build goal is the test target's prerequisites, except where the test
# target builds inside its own recipe
build_goal_of() {
  local copy=$1 target=$2
  case $target in
    test-top) echo tb-build ;;
    top:*) echo build/tb/default/Vlgh_lsu ;;
    *)
      { make -C "$copy" -f "$(makefile_of "$target")" BUILD="$copy/build" -pRrq "$target" 2>/dev/null || true; } |
        awk -v rule="$target:" 'index($0, rule) == 1 { sub(/^[^:]*:[ \t]*/, ""); print; exit }'
      ;;
  esac
}

build() {
  local copy=$1 target=$2 goal
  goal=$(build_goal_of "$copy" "$target")
  [ -n "$goal" ] || fail "no build step known for $target"
  # shellcheck disable=SC2086
  make -C "$copy" -f "$(makefile_of "$target")" BUILD="$copy/build" $goal >>"$copy/mutant.log" 2>&1
}

run_test() {
  local copy=$1 target=$2 limit=$3 goal=$2
  [[ $target != top:* ]] || goal="test-top-one TB_TEST=${target#top:}"
  # shellcheck disable=SC2086
  timeout --kill-after=30 "$limit" \
    make -C "$copy" -f "$(makefile_of "$target")" BUILD="$copy/build" $goal >>"$copy/mutant.log" 2>&1
}

# ----------------------------------------------------------------------------
# Unmutated runs
# ----------------------------------------------------------------------------

# Every test must pass on the unmutated tree, or each mutant would count as killed
base_run() {
  local target=$1 copy=$out/base-${1//:/-} start seconds
  copy_tree "$copy"
  if ! build "$copy" "$target"; then
    echo "run.sh: $target does not build unmutated, see $copy/mutant.log" >&2
    return 1
  fi
  start=$(date +%s)
  if ! run_test "$copy" "$target" 3600; then
    echo "run.sh: $target fails unmutated, see $copy/mutant.log" >&2
    return 1
  fi
  seconds=$(($(date +%s) - start))
  echo "${MUTANT_TIMEOUT:-$((10 * seconds + 60))}" >"$out/base-${target//:/-}.limit"
  printf '%-6s %-12s %-8s %-10s %-12s %5ss\n' base - - "$target" passed "$seconds"
  rm -rf "$copy/build"
}

# Job limit
pids=()
throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
    wait -n || true
  done
}

mkdir -p "$out"
for target in $(cut -f8 <<<"$selected" | sort -u); do
  throttle
  base_run "$target" &
  pids+=($!)
done
for pid in "${pids[@]}"; do
  wait "$pid" || fail "the unmutated tests must pass first"
done

declare -A limit
for target in $(cut -f8 <<<"$selected" | sort -u); do
  limit[$target]=$(cat "$out/base-${target//:/-}.limit")
done

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------

squeeze() { tr -s ' ' <<<"$1" | sed -e 's/^ //' -e 's/ $//'; }

# A line that moved is found by its text when that text occurs once in the file
locate() {
  local path=$1 line=$2 old
  old=$(squeeze "$3")
  if [ "$(squeeze "$(sed -n "${line}p" "$path")")" = "$old" ]; then
    echo "$line"
    return
  fi
  tr -s ' ' <"$path" | sed -e 's/^ //' -e 's/ $//' |
    awk -v old="$old" '$0 == old { found = found " " NR; hits++ } END { if (hits == 1) print found + 0 }'
}

# A failing test is a kill, including its own cycle watchdog. A build error or
# a wall-clock limit is not, whether of timeout here or of a top-level test,
# whose summary exits 3. make exits 2 on any failed recipe, so that code is
# read from the error line of make.
mutant_run() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 unit=$6 kind=$7 target=$8 status=$9
  local copy=$out/$id note= start seconds at original result
  copy_tree "$copy"
  start=$(date +%s)

  at=$(locate "$copy/$file" "$line" "$old")
  if [ -z "$at" ]; then
    result="line gone"
  else
    [ "$at" = "$line" ] || note="moved to line $at"
    original=$(sed -n "${at}p" "$copy/$file")
    LINE_TEXT="${original%%[! ]*}$new" awk -v at="$at" \
      'NR == at { print ENVIRON["LINE_TEXT"]; next } { print }' \
      "$root/$file" >"$copy/$file"
    if cmp -s "$root/$file" "$copy/$file"; then
      echo "run.sh: $id changes nothing" >&2
      return 1
    fi

    if ! build "$copy" "$target"; then
      result=no-build
    elif run_test "$copy" "$target" "${limit[$target]}"; then
      result=survived
    else
      case $? in
        124 | 137) result=timeout ;;
        *) result=killed ;;
      esac
      if grep -q '^make.*\] Error 3$' "$copy/mutant.log"; then result=timeout; fi
    fi
  fi
  seconds=$(($(date +%s) - start))

  case $result:$status in
    survived:waived*) result=waived note="${status#waived }" ;;
    survived:equivalent*) result=equivalent note="${status#equivalent }" ;;
    killed:waived* | killed:equivalent*) result="wrong status" note="killed although marked $status" ;;
  esac
  [ "$result" = survived ] || rm -rf "$copy/build"

  printf '%-6s %-12s %-8s %-10s %-12s %5ss  %s\n' "$id" "$unit" "$kind" "$target" "$result" "$seconds" "$note"
  printf '%s\t%s\t%s\t%s\n' "$id" "$result" "$seconds" "$note" >"$out/$id.result"
}

while IFS=$'\t' read -r -u 3 id file line old new unit kind target status; do
  rm -f "$out/$id.result"
  throttle
  mutant_run "$id" "$file" "$line" "$old" "$new" "$unit" "$kind" "$target" "$status" &
done 3<<<"$selected"
wait

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

declare -A total
failed=0
: >"$out/results.tsv"
for id in $(cut -f1 <<<"$selected"); do
  if [ -f "$out/$id.result" ]; then
    cat "$out/$id.result" >>"$out/results.tsv"
    result=$(cut -f2 "$out/$id.result")
  else
    result=error
  fi
  case $result in
    killed | waived | equivalent) ;;
    *) failed=1 ;;
  esac
  total[$result]=$((${total[$result]:-0} + 1))
done

summary=
for result in killed survived no-build "line gone" timeout "wrong status" waived equivalent error; do
  summary+="${summary:+, }${total[$result]:-0} $result"
done
echo "mutants: $summary"
exit "$failed"
