#!/usr/bin/env bash
# Runs each mutant of the table against its test on a patched copy of the tree.
# Usage: run.sh TABLE ENABLED_TESTS OUT_DIR
# MUTANT_IDS="M39 M40" runs only those rows, MUTANT_JOBS rows run at once (4 by
# default). A survivor listed in equivalent.tsv counts as equivalent only when
# its proof passes on the same copy.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$1
enabled=$2
mkdir -p "$3"
out=$(cd "$3" && pwd)
jobs_max=${MUTANT_JOBS:-4}
report="$out/mutants.txt"
: > "$report"

# One verdict file a row: its class, then the report line with the seconds it took
verdict() {
  echo "$1 $2 ($((SECONDS - start)) s)" > "$out/$id.verdict"
}

run_row() {
  local id=$1 file=$2 line=$3 old=$5 new=$6 test=$7
  local start=$SECONDS
  rm -f "$out/$id.verdict"
  if ! grep -qx "$test" <(sed 's/[[:space:]]*#.*//;/^$/d' "$enabled"); then
    verdict skipped "$id not run: $test is not enabled for mutants yet"
    return
  fi
  local copy="$out/$id/root"
  rm -rf "$out/$id"
  mkdir -p "$copy"
  (cd "$root" && git ls-files -z | tar --null -T - -cf - 2>/dev/null) | tar -C "$copy" -xf -
  local current
  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    verdict broken "$id LINE GONE: $file:$line no longer reads as in the table, put the fault on the line that now does its job, or move the row to removed.tsv if its logic is gone"
    return
  fi
  MUTANT_LINE="$line" MUTANT_NEW="$new" python3 - "$copy/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
index = int(os.environ["MUTANT_LINE"]) - 1
indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + os.environ["MUTANT_NEW"]
open(path, "w").write("\n".join(lines))
PY
  local build="$out/$id/build"
  if ! make -s -C "$copy" KZ_ROOT="$copy" BUILD_DIR="$build" "$build/compile/$test.ok" > "$out/$id/compile.txt" 2>&1; then
    verdict broken "$id DOES NOT BUILD: $file:$line, move the row to removed.tsv"
    return
  fi
  timeout 900 make -s -C "$copy" KZ_ROOT="$copy" BUILD_DIR="$build" "$build/results/$test.result" > "$out/$id/run.txt" 2>&1
  local status=$? proof
  if [ $status -eq 124 ]; then
    verdict survived "$id timed out on the wall clock, not a kill: $file:$line"
  elif grep -q "^FAIL" "$build/results/$test.result" 2>/dev/null; then
    verdict killed "$id killed by $test"
  elif proof=$(grep "^$id	" "$root/dv/mutants/equivalent.tsv" 2>/dev/null | cut -f2) && [ -n "$proof" ]; then
    # A survivor that is listed as equivalent counts only when its proof passes on this copy
    if "$root/formal/equiv/prove.sh" "$root/$proof" "$root" "$copy" "$out/$id/equiv" > "$out/$id/equiv.txt" 2>&1; then
      verdict equivalent "$id survived $test, proved equivalent ($proof)"
    else
      verdict survived "$id SURVIVED $test, and its equivalence proof did not pass: $(grep -c "NOT PROVED" "$out/$id/equiv.txt") of $(grep -c ": " "$out/$id/equiv.txt") proof runs not proved"
    fi
  elif grep -q "^$id	" "$root/dv/mutants/waived.tsv" 2>/dev/null; then
    verdict waived "$id survived $test, waived: $(grep "^$id	" "$root/dv/mutants/waived.tsv" | cut -f2)"
  else
    verdict survived "$id SURVIVED $test: $file:$line"
  fi
}

# Rows in parallel, at most jobs_max at a time. The rows with a proof take longest,
# so they start first.
ids=()
rows=()
while IFS=$'\t' read -r id file line kind old new test; do
  case $id in id | "#"*) continue ;; esac
  if [ -n "${MUTANT_IDS:-}" ] && ! grep -qw "$id" <<< "$MUTANT_IDS"; then
    continue
  fi
  ids+=("$id")
  if grep -q "^$id	" "$root/dv/mutants/equivalent.tsv" 2>/dev/null; then
    rows=("$id	$file	$line	$kind	$old	$new	$test" "${rows[@]}")
  else
    rows+=("$id	$file	$line	$kind	$old	$new	$test")
  fi
done < "$table"
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id file line kind old new test <<< "$row"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
    wait -n
  done
  run_row "$id" "$file" "$line" "$kind" "$old" "$new" "$test" &
done
wait

# Counts in table order. A row without a verdict crashed its runner and counts as not run.
declare -A count=([killed]=0 [equivalent]=0 [survived]=0 [waived]=0 [broken]=0 [skipped]=0)
for id in "${ids[@]}"; do
  if [ -s "$out/$id.verdict" ]; then
    read -r class text < "$out/$id.verdict"
  else
    class=broken
    text="$id gave no verdict: its runner stopped before the end"
  fi
  count[$class]=$((count[$class] + 1))
  echo "$text" >> "$report"
done

cat "$report"
echo "mutants: ${#ids[@]} rows, ${count[killed]} killed, ${count[equivalent]} proved equivalent," \
  "${count[survived]} survived, ${count[waived]} waived, ${count[broken]} not built or line gone," \
  "${count[skipped]} not enabled"
survived=${count[survived]}
if [ "${count[waived]}" -gt 2 ]; then
  echo "more than two waived survivors"
  survived=$((survived + count[waived]))
fi

# A row that cannot be applied or built, or whose test is not enabled, is an unrun check
[ "$survived" -eq 0 ] && [ "${count[broken]}" -eq 0 ] && [ "${count[skipped]}" -eq 0 ]
