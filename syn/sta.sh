#!/usr/bin/env bash
# Times a synthesized database as mapped, or a placed one with PARASITICS=placement, at the slow and
# fast corners, writing the log next to it.
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
odb=${1:?usage: [PARASITICS=placement] syn/sta.sh <odb> [log]}
log=${2:-$(dirname "$odb")/sta.log}
[ -f "$odb" ] || { echo "FAIL sta: no database $odb"; exit 1; }
ODB=$(realpath "$odb") /usr/bin/time -v -o "$log.time" openroad -no_init -exit syn/sta.tcl >"$log" 2>&1
status=$?
grep -E "^(sdc|parasitics|cells|ports|units|step|unit|total|family|wireload total)" "$log"
grep -E "(Maximum resident|Elapsed \(wall)" "$log.time" | sed "s/^\s*/openroad /"
grep "^FAIL" "$log" && exit 1
if [ $status -ne 0 ]; then
  echo "FAIL sta: openroad stopped with status $status, see $log"
  tail -n 5 "$log"
  exit 1
fi

# REQUIRED SECTIONS
sections=("^sdc " "^cells " "^ports " "^units ")
placed=0
[ "${PARASITICS:-}" = placement ] && placed=1 && sections+=("^parasitics placement")
for corner in slow fast; do
  for check in setup hold; do
    sections+=("^unit $corner $check .* slack " "^total $corner $check slack ")
  done
done
sections+=("^register slow setup " "^family slow setup +1 slack " "^family fast hold +1 slack ")
[ $placed = 1 ] || sections+=("^wireload total slow setup slack " "^wireload total fast hold slack "
  "^step wireload ")
for section in "${sections[@]}"; do
  grep -Eq "$section" "$log" || { echo "FAIL sta: no '$section' line, see $log"; exit 1; }
done

# SLACK
# Setup must be at least 0 at both corners. Hold is printed only, since the database has no clock
# tree and the flow repairs hold after it.
verdict=PASS
while read -r _ corner check _ slack _ tns _ failing; do
  if ! [[ $slack =~ ^-?[0-9]+\.[0-9]+$ && $failing =~ ^[0-9]+$ ]]; then
    echo "FAIL sta: unreadable $check slack '$slack' at the $corner corner, see $log"
    verdict=FAIL
  elif [ "$check" = hold ]; then
    echo "hold $corner slack $slack ns, $failing endpoints below 0, before the clock tree"
  elif awk -v slack="$slack" 'BEGIN { exit !(slack < 0) }'; then
    echo "FAIL timing: setup slack $slack ns at the $corner corner, $failing endpoints below 0," \
      "tns $tns ns"
    verdict=FAIL
  else
    echo "setup $corner slack $slack ns, at least 0"
  fi
done < <(grep "^total " "$log")
grep "^register slow setup " "$log" | cut -d' ' -f1-5
[ $verdict = PASS ] || exit 1
echo "PASS timing: setup at least 0 at the slow and fast corners, see $log"
