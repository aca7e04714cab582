#!/usr/bin/env bash
# Run a detailed route once the memory it needs fits beside the routes already running.
#
# Usage: apv_route_slot.sh LEDGER BUDGET_GB NEED_GB NAME COMMAND...
#
# LEDGER lists one line per route that runs: its process, the gigabytes it was given and its name.
# A route starts when the gigabytes of the ledger and its own stay within BUDGET_GB, or when no
# other route runs. Lines of routes that have ended without removing themselves are dropped.
set -euo pipefail

ledger=$1
budget=$2
need=$3
name=$4
shift 4

touch "$ledger"

# Add this route to the ledger if it fits; the caller holds the ledger lock
take() {
  local live used
  live=$(while read -r pid gb who; do
    if kill -0 "$pid" 2>/dev/null; then echo "$pid $gb $who"; fi
  done <"$ledger")
  printf '%s\n' "$live" | sed '/^$/d' >"$ledger"
  used=$(awk '{ total += $2 } END { print total + 0 }' "$ledger")
  if ((used == 0 || used + need <= budget)); then
    echo "$$ $need $name" >>"$ledger"
    return 0
  fi
  return 1
}

waiting=0
exec 9>"$ledger.lock"
while :; do
  flock 9
  if take; then
    flock -u 9
    break
  fi
  flock -u 9
  if ((waiting == 0)); then
    echo "pnr: $name waits for $need GB of the $budget GB given to detailed routes"
    waiting=1
  fi
  sleep 30
done
exec 9>&-

echo "pnr: $name routes with $need GB of the $budget GB given to detailed routes"
set +e
"$@"
status=$?
flock "$ledger.lock" sed -i "/^$$ /d" "$ledger"
exit $status
