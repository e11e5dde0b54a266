#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# draw.sh
# Draw one-line RTL faults into the mutant table
# ----------------------------------------------------------------------------
set -euo pipefail
export LC_ALL=C

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
seed=lagginhorn
count=
since=
files=()

usage() {
  echo "usage: draw.sh [-n count] [-s seed] [-t table] [-d revision] [-f rtl/file.sv]..." >&2
  exit 2
}

while getopts n:s:t:d:f: option; do
  case $option in
    n) count=$OPTARG ;;
    s) seed=$OPTARG ;;
    t) table=$(realpath -m "$OPTARG") ;;
    d) since=$OPTARG ;;
    f) files+=("$OPTARG") ;;
    *) usage ;;
  esac
done
[ "$OPTIND" -gt "$#" ] || usage

# The table must be committed before any run, so a draw never happens in CI
if [ -n "${CI:-}" ]; then
  echo "draw.sh: refusing to draw under CI" >&2
  exit 1
fi

cd "$root"
if [ "${#files[@]}" -eq 0 ]; then
  for file in rtl/lgh_*.sv; do
    case $file in
      rtl/lgh_pkg.sv | rtl/lgh_lsu.sv) ;;
      *) files+=("$file") ;;
    esac
  done
fi

# ----------------------------------------------------------------------------
# Unit and default test of each file
# ----------------------------------------------------------------------------

unit_of() {
  case $1 in
    rtl/lgh_dtlb*.sv) echo dtlb ;;
    rtl/lgh_dcache.sv | rtl/lgh_update_pipe*.sv | rtl/lgh_amo*.sv | rtl/lgh_ram_1r1w.sv) echo up ;;
    rtl/lgh_ecc_*.sv) echo up ;;
    rtl/lgh_lq_wmo.sv | rtl/lgh_sq_rd_order.sv | rtl/lgh_age_prefix.sv) echo wmo ;;
    rtl/lgh_sq*.sv) echo sq ;;
    rtl/lgh_ssp*.sv) echo ssp ;;
    rtl/lgh_lq*.sv | rtl/lgh_sb.sv) echo lq ;;
    rtl/lgh_load_pipe*.sv) echo load_pipe ;;
    rtl/lgh_coh*.sv | rtl/lgh_mshr*.sv) echo coh ;;
    *)
      local name=${1#rtl/lgh_}
      echo "${name%.sv}"
      ;;
  esac
}

# Files without a unit test of their own are caught at the top level
test_of() {
  local unit
  unit=$(unit_of "$1")
  if [ -f "$root/dv/unit/$unit/unit.mk" ]; then
    echo "unit-$unit"
  else
    echo test-top
  fi
}

# ----------------------------------------------------------------------------
# Fault operators
# ----------------------------------------------------------------------------

# Order matters: a row takes operator (id - 1) mod n of the n that fit its line
read -r -d '' operators <<'EOF' || true
function setup() {
  split("eq ne lt le gt ge and or band bor not inv inc dec one zero tern", order, " ")
  pattern["eq"]   = " == ";                from["eq"]   = "==";   to["eq"]   = "!="
  pattern["ne"]   = " != ";                from["ne"]   = "!=";   to["ne"]   = "=="
  pattern["lt"]   = " < ";                 from["lt"]   = "<";    to["lt"]   = "<="
  pattern["le"]   = " <= ";                from["le"]   = "<=";   to["le"]   = "<"
  pattern["gt"]   = " > ";                 from["gt"]   = ">";    to["gt"]   = ">="
  pattern["ge"]   = " >= ";                from["ge"]   = ">=";   to["ge"]   = ">"
  pattern["and"]  = " && ";                from["and"]  = "&&";   to["and"]  = "||"
  pattern["or"]   = " [|][|] ";            from["or"]   = "||";   to["or"]   = "&&"
  pattern["band"] = " & ";                 from["band"] = "&";    to["band"] = "|"
  pattern["bor"]  = " [|] ";               from["bor"]  = "|";    to["bor"]  = "&"
  pattern["not"]  = "![A-Za-z_(]";         from["not"]  = "!";    to["not"]  = ""
  pattern["inv"]  = "~[A-Za-z_(]";         from["inv"]  = "~";    to["inv"]  = ""
  pattern["inc"]  = " [+] 1([^0-9]|$)";    from["inc"]  = "+";    to["inc"]  = "-"
  pattern["dec"]  = " - 1([^0-9]|$)";      from["dec"]  = "-";    to["dec"]  = "+"
  pattern["one"]  = "(^|[^0-9])1'b1";      from["one"]  = "1'b1"; to["one"]  = "1'b0"
  pattern["zero"] = "(^|[^0-9])1'b0";      from["zero"] = "1'b0"; to["zero"] = "1'b1"
  pattern["tern"] = "[?] [^?:;]+ : [^?:;]+;"

  lvalue = "[A-Za-z_][A-Za-z0-9_]*(\\[[^]]*\\])*(\\.[A-Za-z_][A-Za-z0-9_]*(\\[[^]]*\\])*)*"
  nonblocking = "(^|[)]|else|begin)[ \t]*" lvalue "[ \t]*$"
  assignment = "^([A-Za-z_][A-Za-z0-9_]*[ \t]*:[ \t]*)?(else[ \t]+)?(assign[ \t]+)?" lvalue "[ \t]*([|&^+-]?=|<=)[ \t]"
  field = "^[a-z_][a-z0-9_]*:[ \t]"
  control_word = "(^|[^A-Za-z0-9])(valid|vld|ready|rdy|en|enable|we|state|ptr|pointer|cnt|count|sel|select)([^A-Za-z0-9]|$)"
}

function trim(text) {
  sub(/^[ \t]+/, "", text)
  sub(/[ \t]+$/, "", text)
  return text
}

# Start of the first use of an operator, 0 if none
function find(code, op,    offset, rest, at) {
  offset = 0
  rest = code
  while (match(rest, pattern[op])) {
    at = offset + RSTART + index(substr(rest, RSTART, RLENGTH), from[op]) - 1
    if (op != "le" || substr(code, 1, at - 1) !~ nonblocking) return at
    offset = at + 1
    rest = substr(code, offset + 1)
  }
  return 0
}

function fits(code, op) {
  return op == "tern" ? match(code, pattern[op]) > 0 : find(code, op) > 0
}

function mutate(code, op,    at, arms, split_at) {
  if (op == "tern") {
    match(code, pattern[op])
    arms = substr(code, RSTART + 2, RLENGTH - 3)
    split_at = index(arms, " : ")
    return substr(code, 1, RSTART + 1) substr(arms, split_at + 3) " : " \
        substr(arms, 1, split_at - 1) substr(code, RSTART + RLENGTH - 1)
  }
  at = find(code, op)
  return substr(code, 1, at - 1) to[op] substr(code, at + length(from[op]))
}

# Code part of a trimmed line, without its trailing comment
function code_of(text) {
  sub(/[ \t]*\/\/.*$/, "", text)
  return text
}
EOF

# ----------------------------------------------------------------------------
# Candidate lines
# ----------------------------------------------------------------------------

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Lines under `ifdef are skipped because only one branch is simulated, and
# reset lines are skipped because every test kills them on the first cycle.
awk "$operators"'
  BEGIN { setup() }
  FNR == 1 { nest = 0; condition = 0; statement = 0 }
  /^[ \t]*`(ifdef|ifndef)/ { nest++ }
  /^[ \t]*`endif/ { nest--; next }
  {
    text = trim($0)
    code = code_of(text)
    control = condition > 0 || statement
    if (match(code, /(^|[^A-Za-z0-9_])(if|case|casez|casex)[ \t]*[(]/)) {
      control = 1
      rest = substr(code, RSTART)
      condition = gsub(/[(]/, "(", rest) - gsub(/[)]/, ")", rest)
    } else if (condition > 0) {
      rest = code
      condition += gsub(/[(]/, "(", rest) - gsub(/[)]/, ")", rest)
    }
    steers = match(code, assignment) && substr(code, 1, RLENGTH) ~ control_word
    steers = steers || match(code, field) && substr(code, 1, RLENGTH) ~ control_word
    if (steers) control = 1
    if (code ~ /;/) statement = 0
    else if (steers) statement = 1

    if (nest > 0 || code == "" || index($0, "\t") || code ~ /[`"$]|rst_ni/) next
    if (code ~ /^(localparam|parameter|typedef|for|assert|assume|cover)([^A-Za-z0-9_]|$)/) next
    for (i = 1; i in order; i++) {
      if (fits(code, order[i])) {
        printf "%s\t%d\t%s\t%s\n", FILENAME, FNR, control ? "control" : "data", text
        break
      }
    }
  }
' "${files[@]}" >"$work/candidates"

# With -d, only lines added or changed since that revision are candidates
if [ -n "$since" ]; then
  git rev-parse --verify -q "$since^{commit}" >/dev/null || { echo "draw.sh: no revision $since" >&2; exit 2; }
  git diff -U0 "$since" -- "${files[@]}" | awk '
    /^\+\+\+ b\// { file = substr($0, 7); next }
    /^@@/ {
      split($3, range, ",")
      first = substr(range[1], 2) + 0
      lines = (2 in range) ? range[2] + 0 : 1
      for (line = first; line < first + lines; line++) print file "\t" line
    }
  ' >"$work/changed"
  awk -F'\t' 'FILENAME == ARGV[1] { changed[$1 "\t" $2]; next } ($1 "\t" $2) in changed' \
    "$work/changed" "$work/candidates" >"$work/candidates.new"
  mv "$work/candidates.new" "$work/candidates"
fi

# ----------------------------------------------------------------------------
# Existing rows
# ----------------------------------------------------------------------------

if [ ! -f "$table" ]; then
  mkdir -p "$(dirname "$table")"
  {
    echo "# Deliberate test bugs. Each row is a one-line RTL fault that run.sh applies to a copy of the tree, never to rtl/ itself."
    printf 'id\tfile\tline\told\tnew\tunit\tkind\ttest\tstatus\n'
  } >"$table"
fi

awk -F'\t' '!/^#/ && $1 != "id" { print $2 "\t" $3; print $2 "\t" $4 }' "$table" >"$work/taken"
rows=$(awk -F'\t' '!/^#/ && $1 != "id"' "$table" | wc -l)
controls=$(awk -F'\t' '!/^#/ && $1 != "id" && $7 == "control"' "$table" | wc -l)
last=$(awk -F'\t' '!/^#/ && $1 != "id" { sub(/^m/, "", $1); if ($1 + 0 > last) last = $1 + 0 } END { print last + 0 }' "$table")

if [ -z "$count" ]; then
  if [ "$rows" -gt 0 ]; then
    echo "draw.sh: the table has rows, so a later draw must give -n" >&2
    exit 2
  fi
  count=30
fi

# Keep the whole table half control
want=$(((rows + count + 1) / 2 - controls))
want=$((want < 0 ? 0 : want > count ? count : want))

# A line already drawn stays out even after it has moved
awk -F'\t' 'FILENAME == ARGV[1] { taken[$0]; next } !(($1 "\t" $2) in taken || ($1 "\t" $4) in taken)' \
  "$work/taken" "$work/candidates" >"$work/free"

# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------

random_bytes() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt -md sha256 </dev/zero 2>/dev/null
}

draw() {
  local kind=$1 number=$2
  awk -F'\t' -v kind="$kind" '$3 == kind' "$work/free" >"$work/$kind"
  if [ "$(wc -l <"$work/$kind")" -lt "$number" ]; then
    echo "draw.sh: fewer than $number free $kind lines" >&2
    exit 1
  fi
  shuf -n "$number" --random-source=<(random_bytes "$seed-$kind") "$work/$kind"
}

{
  draw control "$want"
  draw data $((count - want))
} | sort -t$'\t' -k1,1 -k2,2n >"$work/drawn"

# ----------------------------------------------------------------------------
# Faults
# ----------------------------------------------------------------------------

while IFS=$'\t' read -r file line kind text; do
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$file" "$line" "$kind" "$text" "$(unit_of "$file")" "$(test_of "$file")"
done <"$work/drawn" | awk -F'\t' -v last="$last" "$operators"'
  BEGIN { setup(); OFS = "\t" }
  {
    id = last + NR
    code = code_of($4)
    fitting = 0
    for (i = 1; i in order; i++) {
      if (fits(code, order[i])) fitting_op[++fitting] = order[i]
    }
    op = fitting_op[(id - 1) % fitting + 1]
    changed = mutate(code, op) substr($4, length(code) + 1)
    print sprintf("m%03d", id), $1, $2, $4, changed, $5, $3, $6, "open"
  }
' >>"$table"

echo "draw.sh: added $count rows ($want control) to $table"
