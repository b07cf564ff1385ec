#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and run its test
# =============================================================================
set -euo pipefail

usage="usage: run.sh TABLE OUT_DIR [--dry-run] [--only ID] [--jobs N]"
table=${1:?$usage}
out_dir=${2:?$usage}
shift 2
dry_run=0
only=""
jobs=${JOBS:-2}
while [ $# -gt 0 ]; do
  case "$1" in
    --dry-run) dry_run=1 ;;
    --only) only=$2; shift ;;
    --jobs) jobs=$2; shift ;;
    *) echo "$usage" >&2; exit 2 ;;
  esac
  shift
done

root=$(cd "$(dirname "$0")/../.." && pwd)
waivers="$root/dv/mutants/waivers.txt"
equivalents="$root/dv/mutants/equivalent.txt"
table=$(cd "$(dirname "$table")" && pwd)/$(basename "$table")
mkdir -p "$out_dir"
out_dir=$(cd "$out_dir" && pwd)
report="$out_dir/report.tsv"

# A hung mutant is stopped by this limit and counts as no verdict, not a kill
test_timeout=${MUTANT_TIMEOUT:-300}
equiv_timeout=${EQUIV_TIMEOUT:-900}

# The search units unroll loops past the reader's default limit
read_options="--unroll-limit 1000000"

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
# Copy of the tree without build products and history
copy_tree() {
  local dest=$1
  rm -rf "$dest"
  mkdir -p "$dest"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$dest" -xf -
}

# Replace the recorded text, found by content. The recorded line number only
# breaks a tie between equal lines, so edits above the line do not stale it.
apply_mutant() {
  python3 - "$@" << 'PYTHON'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as handle:
    lines = handle.readlines()
matches = [index for index, line in enumerate(lines, 1)
           if line.split("//", 1)[0].strip() == old]
if not matches:
    sys.exit("line gone")
target = min(matches, key=lambda index: abs(index - number))
line = lines[target - 1]
indent = line[: len(line) - len(line.lstrip())]
lines[target - 1] = indent + new + "\n"
with open(path, "w") as handle:
    handle.writelines(lines)
notes = []
if target != number:
    notes.append(f"found at line {target}")
if len(matches) > 1:
    notes.append(f"{len(matches)} equal lines, nearest taken")
print(", ".join(notes))
PYTHON
}

waived() {
  [ -f "$waivers" ] && grep -q "^$1[[:space:]]" "$waivers"
}

listed_equivalent() {
  [ -f "$equivalents" ] && grep -q "^$1[[:space:]]" "$equivalents"
}

# Equivalence of the mutated module with the original. Every design source is
# read, so the module may instantiate others. A mutant whose elaborated netlist
# equals the original's needs no solver. That is checked first, because eqy
# does not finish on the search units. Any other mutant goes to eqy.
#   prove_equivalent TREE FILE
prove_equivalent() {
  local tree=$1 file=$2 module sources side
  module=$(basename "$file" .sv)
  mkdir -p "$tree/equiv/gold" "$tree/equiv/gate"
  cp "$root"/rtl/*.sv "$tree/equiv/gold/"
  cp "$tree"/rtl/*.sv "$tree/equiv/gate/"
  sources=$(cd "$root/rtl" && ls hdo_pkg.sv; ls *.sv | grep -v '^hdo_pkg\.sv$')
  : > "$tree/equiv.log"

  # Netlists are written without attributes, which hold the source paths
  for side in gold gate; do
    if ! (cd "$tree/equiv" && timeout --kill-after=10 "$equiv_timeout" yosys -q \
        -p "read_slang $(printf "$side/%s " $sources) $read_options --top $module" \
        -p "prep -top $module" -p memory_map -p "write_verilog -noattr $side.v") \
        >> "$tree/equiv.log" 2>&1; then
      echo "elaboration of the $side design failed" >> "$tree/equiv.log"
      return 1
    fi
  done
  if cmp -s "$tree/equiv/gold.v" "$tree/equiv/gate.v"; then
    echo "elaborated netlists identical" >> "$tree/equiv.log"
    equiv_method="identical elaborated netlists"
    return 0
  fi

  cat > "$tree/equiv/mutant.eqy" << EQY
[gold]
read_slang $(printf 'gold/%s ' $sources) $read_options --top $module
prep -top $module
memory_map

[gate]
read_slang $(printf 'gate/%s ' $sources) $read_options --top $module
prep -top $module
memory_map

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
EQY
  equiv_method="eqy"
  (cd "$tree/equiv" && timeout --kill-after=10 "$equiv_timeout" eqy -f mutant.eqy) \
    >> "$tree/equiv.log" 2>&1
}

# One mutant from copy to verdict, written to its own folder
#   run_one ID FILE LINE OLD NEW TEST
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local tree="$out_dir/$id" verdict detail note bench select
  copy_tree "$tree"

  if ! note=$(apply_mutant "$tree/$file" "$line" "$old" "$new" 2>&1); then
    verdict=stale; detail="$note"
  elif [ "$dry_run" = 1 ]; then
    verdict=applied
    detail="$(diff "$root/$file" "$tree/$file" | grep '^>' | head -1 | sed 's/^> *//')"
  else
    case "$test" in
      unit/*) bench=${test#unit/}; select=(UNITS="$bench" CASES=) ;;
      top/grand/*) bench=grand; select=(UNITS= CASES="${test#top/}") ;;
      top/comb/*) bench=comb; select=(UNITS= CASES="${test#top/}") ;;
      top/*) bench=top; select=(UNITS= CASES="${test#top/}") ;;
      *) bench="" ;;
    esac
    if [ -z "$bench" ]; then
      verdict=error; detail="unknown test name"
    # A mutant that does not build is no kill
    elif ! make -C "$tree" --no-print-directory sim-build TB="$bench" BUILD=build \
        > "$tree/build.log" 2>&1; then
      verdict=no-build; detail="see $tree/build.log"
    elif make -C "$tree" --no-print-directory test WITH_MODEL=0 BUILD=build JOBS=1 \
        TEST_TIMEOUT="$test_timeout" "${select[@]}" > "$tree/test.log" 2>&1; then
      if listed_equivalent "$id"; then
        if prove_equivalent "$tree" "$file"; then
          verdict=equivalent; detail="proved by $equiv_method, see $tree/equiv.log"
        else
          verdict=error; detail="equivalence not proved, see $tree/equiv.log"
        fi
      elif waived "$id"; then
        verdict=waived; detail="$(grep "^$id" "$waivers" | cut -f2-)"
      else
        verdict=survived; detail="test passes with the fault"
      fi
    elif grep -q "wall-clock time-out" "$tree/test.log"; then
      verdict=timeout; detail="wall-clock limit, no kill"
    elif grep -qE "^FAIL +$test:" "$tree/test.log"; then
      verdict=killed; detail="$(grep -E "^FAIL +$test:" "$tree/test.log" | head -1)"
    else
      verdict=error; detail="no verdict, see $tree/test.log"
    fi
    [ -n "$note" ] && detail="$detail ($note)"
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$test" "$verdict" "$detail" \
    > "$tree/verdict.tsv"
  # Only the verdict and the logs are kept
  if [ -f "$tree/build/test/simulator/$test.log" ]; then
    cp "$tree/build/test/simulator/$test.log" "$tree/simulation.log"
  fi
  find "$tree" -mindepth 1 -maxdepth 1 ! -name '*.log' ! -name verdict.tsv \
    -exec rm -rf {} +
  printf '%-5s %-9s %s:%s  %s  %s\n' "$id" "$verdict" "$file" "$line" "$test" "$detail"
}

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
ids=()
while IFS=$'\t' read -r id file line old new test _; do
  case "$id" in ''|'#'*|id) continue ;; esac
  if [ -n "$only" ] && [ "$id" != "$only" ]; then
    continue
  fi
  ids+=("$id")
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n || true
  done
  run_one "$id" "$file" "$line" "$old" "$new" "$test" &
done < "$table"
wait

printf 'id\tfile\tline\ttest\tverdict\tdetail\n' > "$report"
killed=0
survived=0
unrun=0
for id in "${ids[@]}"; do
  if [ ! -f "$out_dir/$id/verdict.tsv" ]; then
    printf '%s\t-\t-\t-\terror\tno verdict written\n' "$id" >> "$report"
    unrun=$((unrun + 1))
    continue
  fi
  cat "$out_dir/$id/verdict.tsv" >> "$report"
  case "$(cut -f5 "$out_dir/$id/verdict.tsv")" in
    killed) killed=$((killed + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    waived|equivalent|applied) ;;
    *) unrun=$((unrun + 1)) ;;
  esac
done

if [ ${#ids[@]} = 0 ]; then
  echo "mutants: no row to run in $table"
  exit 1
fi
waived_count=$(cut -f5 "$report" | grep -c '^waived$' || true)
equivalent_count=$(cut -f5 "$report" | grep -c '^equivalent$' || true)
echo "mutants: ${#ids[@]} rows, $killed killed, $survived survived," \
  "$equivalent_count proved equivalent, $waived_count waived, $unrun not run to a verdict"
echo "report: $report"
if [ "$dry_run" = 1 ]; then
  echo "dry run: mutants applied, no test run"
  [ "$unrun" = 0 ]
  exit
fi
if [ "$waived_count" -gt 2 ]; then
  echo "mutants: $waived_count waived, at most 2 may be"
  exit 1
fi
[ "$survived" = 0 ] && [ "$unrun" = 0 ]
