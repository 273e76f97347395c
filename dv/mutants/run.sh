#!/usr/bin/env bash
# Runs each mutant of the table against its test on a patched copy of the tree.
# Usage: run.sh TABLE ENABLED_TESTS OUT_DIR
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$1
enabled=$2
out=$3
mkdir -p "$out"
killed=0
survived=0
skipped=0
broken=0
waived=0
report="$out/mutants.txt"
: > "$report"

while IFS=$'\t' read -r id file line kind old new test; do
  case $id in id | "#"*) continue ;; esac
  if ! grep -qx "$test" <(sed 's/[[:space:]]*#.*//;/^$/d' "$enabled"); then
    echo "$id not run: $test is not enabled for mutants yet" >> "$report"
    skipped=$((skipped + 1))
    continue
  fi
  copy="$out/$id/root"
  rm -rf "$out/$id"
  mkdir -p "$copy"
  (cd "$root" && git ls-files -z | tar --null -T - -cf - 2>/dev/null) | tar -C "$copy" -xf -
  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    echo "$id line gone: $file:$line no longer reads as in the table" >> "$report"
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
    echo "$id does not build: $file:$line" >> "$report"
    broken=$((broken + 1))
    continue
  fi
  timeout 900 make -s -C "$copy" KZ_ROOT="$copy" BUILD_DIR="$build" "$build/results/$test.result" > "$out/$id/run.txt" 2>&1
  status=$?
  if [ $status -eq 124 ]; then
    echo "$id timed out on the wall clock, not a kill: $file:$line" >> "$report"
    survived=$((survived + 1))
  elif grep -q "^FAIL" "$build/results/$test.result" 2>/dev/null; then
    echo "$id killed by $test" >> "$report"
    killed=$((killed + 1))
  elif grep -q "^$id	" "$root/dv/mutants/waived.tsv" 2>/dev/null; then
    echo "$id survived $test, waived: $(grep "^$id	" "$root/dv/mutants/waived.tsv" | cut -f2)" >> "$report"
    waived=$((waived + 1))
  else
    echo "$id SURVIVED $test: $file:$line" >> "$report"
    survived=$((survived + 1))
  fi
done < "$table"

cat "$report"
echo "mutants: $killed killed, $survived survived, $waived waived, $broken not built or line gone, $skipped not enabled"
if [ "$waived" -gt 2 ]; then
  echo "more than two waived survivors"
  survived=$((survived + waived))
fi
[ "$survived" -eq 0 ]
