#!/usr/bin/env bash
# Buffers a synthesized database and times it at the slow corner, writing the log next to it.
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
odb=${1:?usage: syn/sta.sh <1_synth.odb> [log]}
log=${2:-$(dirname "$odb")/sta_slow.log}
[ -f "$odb" ] || { echo "FAIL sta: no database $odb"; exit 1; }
ODB=$(realpath "$odb") openroad -no_init -exit syn/sta_slow.tcl >"$log" 2>&1
status=$?
grep -E "^(ports|cells|unit|path|worst slack|wns|tns|wireload)" "$log"
for section in "^ports " "^cells synthesized" "^cells buffered" "^unit " "^worst slack max" \
  "^wns max" "^tns max" "^wireload "; do
  grep -q "$section" "$log" || { echo "FAIL sta: no '$section' line, see $log"; exit 1; }
done
[ $status -eq 0 ] || { echo "FAIL sta: openroad stopped, see $log"; tail -n 5 "$log"; exit 1; }
grep -q "^FAIL" "$log" && { grep "^FAIL" "$log"; exit 1; }
worst=$(sed -n 's/^worst slack max //p' "$log")
if awk -v slack="$worst" 'BEGIN { exit !(slack < 0) }'; then
  echo "FAIL timing: worst slack $worst ns at the slow corner, see $log"
  exit 1
fi
echo "PASS timing: worst slack $worst ns at the slow corner, see $log"
