#!/usr/bin/env bash
# Times a synthesized database as mapped at the slow and fast corners, writing the log next to it.
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
# Setup margin for wires (ns): the largest register-to-register loss from the netlist as mapped to
# the routed unit, rounded up, in the margin table of doc/design/layout.rst.
wire_margin=5.8
odb=${1:?usage: syn/sta.sh <1_synth.odb> [log]}
log=${2:-$(dirname "$odb")/sta.log}
[ -f "$odb" ] || { echo "FAIL sta: no database $odb"; exit 1; }
ODB=$(realpath "$odb") /usr/bin/time -v -o "$log.time" openroad -no_init -exit syn/sta.tcl >"$log" 2>&1
status=$?
grep -E "^(sdc|cells|ports|units|step|unit|total|family|wireload total)" "$log"
grep -E "(Maximum resident|Elapsed \(wall)" "$log.time" | sed "s/^\s*/openroad /"
grep "^FAIL" "$log" && exit 1
if [ $status -ne 0 ]; then
  echo "FAIL sta: openroad stopped with status $status, see $log"
  tail -n 5 "$log"
  exit 1
fi

# REQUIRED SECTIONS
sections=("^sdc " "^cells " "^ports " "^units ")
for corner in slow fast; do
  for check in setup hold; do
    sections+=("^unit $corner $check .* slack " "^total $corner $check slack ")
  done
done
sections+=("^register slow setup " "^family slow setup +1 slack " "^family fast hold +1 slack "
  "^wireload total slow setup slack " "^wireload total fast hold slack " "^step wireload ")
for section in "${sections[@]}"; do
  grep -Eq "$section" "$log" || { echo "FAIL sta: no '$section' line, see $log"; exit 1; }
done

# SLACK
# Slow setup must keep the wire margin and fast setup 0. Hold is printed only, since the netlist has
# no clock tree and the flow repairs hold after it.
echo "margin slow setup $wire_margin ns for wires"
verdict=PASS
while read -r _ corner check _ slack _ tns _ failing; do
  required=0
  [ "$corner $check" = "slow setup" ] && required=$wire_margin
  if ! [[ $slack =~ ^-?[0-9]+\.[0-9]+$ && $failing =~ ^[0-9]+$ ]]; then
    echo "FAIL sta: unreadable $check slack '$slack' at the $corner corner, see $log"
    verdict=FAIL
  elif [ "$check" = hold ]; then
    echo "hold $corner slack $slack ns, $failing endpoints below 0, before the clock tree"
  elif awk -v slack="$slack" -v required="$required" 'BEGIN { exit !(slack < required) }'; then
    echo "FAIL timing: setup slack $slack ns at the $corner corner, below $required ns," \
      "$failing endpoints below 0, tns $tns ns"
    verdict=FAIL
  else
    echo "setup $corner slack $slack ns, at least $required ns"
  fi
done < <(grep "^total " "$log")
grep "^register slow setup " "$log" | cut -d' ' -f1-5
[ $verdict = PASS ] || exit 1
echo "PASS timing: slow setup at least the $wire_margin ns margin and fast setup at least 0, see $log"
