#!/usr/bin/env bash
# Proves a patched tree equal to the design with one eqy configuration, once for
# each parameter set its "# parameters:" line names.
# Usage: prove.sh CONFIG GOLD_ROOT GATE_ROOT WORK_DIR
set -u
config=$1
gold=$2
gate=$3
work=$4
name=$(basename "$config" .eqy)
mkdir -p "$work"

sets=$(sed -n 's/^# parameters: *//p' "$config")
[ -n "$sets" ] || sets=default

failed=0
for set in $sets; do
  params=""
  if [ "$set" != default ]; then
    params=$(tr ',' '\n' <<< "$set" | sed 's/^/-G /' | tr '\n' ' ')
  fi
  job="$name-$(tr ',=' '__' <<< "$set")"
  sed -e "s#@GOLD@#$gold#g" -e "s#@GATE@#$gate#g" -e "s#@PARAMS@#$params#g" \
    "$config" > "$work/$job.eqy"
  start=$SECONDS
  (cd "$work" && eqy -f "$job.eqy" > "$job.log" 2>&1)
  rc=$?

  # Only a full pass counts, an undecided or failed partition does not
  if [ $rc -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$work/$job.log"; then
    echo "$name $set: proved equivalent ($((SECONDS - start)) s)"
  else
    echo "$name $set: NOT PROVED, eqy exit $rc, see $work/$job.log ($((SECONDS - start)) s)"
    failed=1
  fi
done
exit $failed
