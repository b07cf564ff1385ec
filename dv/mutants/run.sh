#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and run its test
# =============================================================================
set -euo pipefail

usage="usage: run.sh TABLE OUT_DIR [--dry-run] [--only ID]"
table=${1:?$usage}
out_dir=${2:?$usage}
shift 2
dry_run=0
only=""
while [ $# -gt 0 ]; do
  case "$1" in
    --dry-run) dry_run=1 ;;
    --only) only=$2; shift ;;
    *) echo "$usage" >&2; exit 2 ;;
  esac
  shift
done

root=$(cd "$(dirname "$0")/../.." && pwd)
waivers="$root/dv/mutants/waivers.txt"
mkdir -p "$out_dir"
out_dir=$(cd "$out_dir" && pwd)
report="$out_dir/report.tsv"
printf 'id\tfile\tline\ttest\tverdict\tdetail\n' > "$report"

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

# Replace one line when it still holds the recorded text, keeping its indent
apply_mutant() {
  python3 - "$@" << 'PYTHON'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as handle:
    lines = handle.readlines()
if number > len(lines):
    sys.exit("line gone")
line = lines[number - 1]
code = line.split("//", 1)[0].strip()
if code != old:
    sys.exit(f"line changed: {code}")
indent = line[: len(line) - len(line.lstrip())]
lines[number - 1] = indent + new + "\n"
with open(path, "w") as handle:
    handle.writelines(lines)
PYTHON
}

waived() {
  [ -f "$waivers" ] && grep -q "^$1[[:space:]]" "$waivers"
}

record() {
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$@" >> "$report"
  printf '%-5s %-10s %s:%s  %s  %s\n' "$1" "$5" "$2" "$3" "$4" "$6"
}

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
killed=0
survived=0
unrun=0
while IFS=$'\t' read -r id file line old new test kind; do
  case "$id" in ''|'#'*|id) continue ;; esac
  if [ -n "$only" ] && [ "$id" != "$only" ]; then
    continue
  fi

  tree="$out_dir/$id"
  copy_tree "$tree"
  if ! detail=$(apply_mutant "$tree/$file" "$line" "$old" "$new" 2>&1); then
    record "$id" "$file" "$line" "$test" stale "$detail"
    unrun=$((unrun + 1))
    continue
  fi
  if [ "$dry_run" = 1 ]; then
    record "$id" "$file" "$line" "$test" applied "$(diff "$root/$file" "$tree/$file" | grep '^>' | head -1)"
    continue
  fi

  # A mutant that does not build is no kill
  case "$test" in
    unit/*) bench=${test#unit/}; select="UNITS=$bench CASES=" ;;
    top/*) bench=top; select="UNITS= CASES=${test#top/}" ;;
    *) record "$id" "$file" "$line" "$test" error "unknown test name"; unrun=$((unrun + 1)); continue ;;
  esac
  if ! make -C "$tree" --no-print-directory sim-build TB="$bench" BUILD=build \
      > "$tree/build.log" 2>&1; then
    record "$id" "$file" "$line" "$test" no-build "see $tree/build.log"
    unrun=$((unrun + 1))
    continue
  fi

  # shellcheck disable=SC2086
  if make -C "$tree" --no-print-directory test WITH_MODEL=0 BUILD=build $select \
      > "$tree/test.log" 2>&1; then
    if waived "$id"; then
      record "$id" "$file" "$line" "$test" waived "$(grep "^$id" "$waivers" | cut -f2-)"
    else
      record "$id" "$file" "$line" "$test" survived "test passes with the fault"
      survived=$((survived + 1))
    fi
  elif grep -q "wall-clock time-out" "$tree/test.log"; then
    record "$id" "$file" "$line" "$test" timeout "wall-clock limit, no kill"
    unrun=$((unrun + 1))
  elif grep -qE "^FAIL +$test:" "$tree/test.log"; then
    record "$id" "$file" "$line" "$test" killed "$(grep -E "^FAIL +$test:" "$tree/test.log" | head -1)"
    killed=$((killed + 1))
  else
    record "$id" "$file" "$line" "$test" error "no verdict, see $tree/test.log"
    unrun=$((unrun + 1))
  fi
done < "$table"

echo "mutants: $killed killed, $survived survived, $unrun not run to a verdict"
echo "report: $report"
if [ "$dry_run" = 1 ]; then
  echo "dry run: mutants applied, no test run"
  exit 0
fi
[ "$survived" = 0 ] && [ "$unrun" = 0 ]
