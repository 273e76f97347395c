#!/usr/bin/env bash
# Proves a patched tree equal to the design with one eqy configuration, once for
# each parameter set its "# parameters:" line names, or with one SymbiYosys
# miter (.sby) in prove mode.
# Usage: prove.sh CONFIG GOLD_ROOT GATE_ROOT WORK_DIR
set -u
config=$1
gold=$2
gate=$3
work=$4
mkdir -p "$work"

# SymbiYosys miter, which counts only as a full pass of k-induction or PDR
if [ "${config##*.}" = sby ]; then
  name=$(basename "$config" .sby)
  sed -e "s#@GOLD@#$gold#g" -e "s#@GATE@#$gate#g" "$config" > "$work/$name.sby"
  start=$SECONDS
  (cd "$work" && sby -f "$name.sby" > "$name.log" 2>&1)
  rc=$?
  if [ $rc -eq 0 ] && grep -qx "mode prove" "$work/$name.sby" &&
      grep -q "DONE (PASS, rc=0)" "$work/$name.log"; then
    echo "$name: proved equivalent ($((SECONDS - start)) s)"
    exit 0
  fi
  echo "$name: NOT PROVED, sby exit $rc, see $work/$name.log ($((SECONDS - start)) s)"
  exit 1
fi

name=$(basename "$config" .eqy)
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
  (cd "$work" && eqy -f -j "$(nproc)" "$job.eqy" > "$job.log" 2>&1)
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
