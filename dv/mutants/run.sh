#!/usr/bin/env bash
# Runs each mutant of the table against its test on a patched copy of the tree.
# Usage: run.sh TABLE ENABLED_TESTS OUT_DIR
# MUTANT_IDS="M39 M40" runs only those rows. A survivor listed in equivalent.tsv
# counts as equivalent only when its eqy proof passes on the same copy.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$1
enabled=$2
mkdir -p "$3"
out=$(cd "$3" && pwd)
killed=0
survived=0
skipped=0
broken=0
waived=0
equivalent=0
report="$out/mutants.txt"
: > "$report"

# One report line a row, with the seconds it took
note() {
  echo "$* ($((SECONDS - start)) s)" >> "$report"
}

while IFS=$'\t' read -r id file line kind old new test; do
  case $id in id | "#"*) continue ;; esac
  if [ -n "${MUTANT_IDS:-}" ] && ! grep -qw "$id" <<< "$MUTANT_IDS"; then
    continue
  fi
  start=$SECONDS
  if ! grep -qx "$test" <(sed 's/[[:space:]]*#.*//;/^$/d' "$enabled"); then
    note "$id not run: $test is not enabled for mutants yet"
    skipped=$((skipped + 1))
    continue
  fi
  copy="$out/$id/root"
  rm -rf "$out/$id"
  mkdir -p "$copy"
  (cd "$root" && git ls-files -z | tar --null -T - -cf - 2>/dev/null) | tar -C "$copy" -xf -
  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    note "$id LINE GONE: $file:$line no longer reads as in the table, move the row to removed.tsv"
    broken=$((broken + 1))
    continue
  fi
  MUTANT_LINE="$line" MUTANT_OLD="$old" MUTANT_NEW="$new" python3 - "$copy/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
index = int(os.environ["MUTANT_LINE"]) - 1
indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + os.environ["MUTANT_NEW"]
open(path, "w").write("\n".join(lines))
PY
  build="$out/$id/build"
  if ! make -s -C "$copy" KZ_ROOT="$copy" BUILD_DIR="$build" "$build/compile/$test.ok" > "$out/$id/compile.txt" 2>&1; then
    note "$id DOES NOT BUILD: $file:$line, move the row to removed.tsv"
    broken=$((broken + 1))
    continue
  fi
  timeout 900 make -s -C "$copy" KZ_ROOT="$copy" BUILD_DIR="$build" "$build/results/$test.result" > "$out/$id/run.txt" 2>&1
  status=$?
  if [ $status -eq 124 ]; then
    note "$id timed out on the wall clock, not a kill: $file:$line"
    survived=$((survived + 1))
  elif grep -q "^FAIL" "$build/results/$test.result" 2>/dev/null; then
    note "$id killed by $test"
    killed=$((killed + 1))
  elif proof=$(grep "^$id	" "$root/dv/mutants/equivalent.tsv" 2>/dev/null | cut -f2) && [ -n "$proof" ]; then
    # A survivor that is listed as equivalent counts only when its proof passes on this copy
    if "$root/formal/equiv/prove.sh" "$root/$proof" "$root" "$copy" "$out/$id/equiv" > "$out/$id/equiv.txt" 2>&1; then
      note "$id survived $test, proved equivalent by eqy ($proof)"
      equivalent=$((equivalent + 1))
    else
      note "$id SURVIVED $test, and its equivalence proof did not pass: $(grep -c "NOT PROVED" "$out/$id/equiv.txt") of $(grep -c ": " "$out/$id/equiv.txt") parameter sets not proved"
      survived=$((survived + 1))
    fi
  elif grep -q "^$id	" "$root/dv/mutants/waived.tsv" 2>/dev/null; then
    note "$id survived $test, waived: $(grep "^$id	" "$root/dv/mutants/waived.tsv" | cut -f2)"
    waived=$((waived + 1))
  else
    note "$id SURVIVED $test: $file:$line"
    survived=$((survived + 1))
  fi
done < "$table"

cat "$report"
echo "mutants: $killed killed, $equivalent proved equivalent, $survived survived, $waived waived," \
  "$broken not built or line gone, $skipped not enabled"
if [ "$waived" -gt 2 ]; then
  echo "more than two waived survivors"
  survived=$((survived + waived))
fi

# A row that cannot be applied or built is an unrun check until it moves to removed.tsv
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
