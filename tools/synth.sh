#!/usr/bin/env bash
# Synthesis of one block:
# synth.sh TOP OUT_DIR SDC FILE_LIST THREADS MEMORY_MAX_BITS [KEPT_MODULES] [PARAMETERS]
# Runs synth.tcl and adds the slack of gatesyn's FLOW-040 note and the ends of
# its path (FLOW-046) to the summary. Where modules are built apart, that note
# times the whole design again across their borders, so it is checked too.
set -uo pipefail

out=$2
kept=${7:-}
mkdir -p "$out"

gatesyn "$(dirname "$0")/synth.tcl" "$@" 2>&1 | tee "$out/synth.log"
status=${PIPESTATUS[0]}

# Read the whole-design slack of the note
note=$(grep -o 'the clock of [0-9]* ps is \(met with [0-9]* ps to spare\|missed by [0-9]* ps\)' \
  "$out/synth.log" | tail -n 1)
if [[ $note =~ met\ with\ ([0-9]+) ]]; then
  whole=${BASH_REMATCH[1]}
elif [[ $note =~ missed\ by\ ([0-9]+) ]]; then
  whole=-${BASH_REMATCH[1]}
else
  echo "synthesis: no whole-design slack in $out/synth.log"
  exit 1
fi
echo "whole_slack $whole" >> "$out/summary.txt"
echo "synthesis: whole-design slack $whole ps"

# Name the ends of the path behind that slack (FLOW-046)
path=$(grep -o 'FLOW-046\] the latest path runs from [^ ]* to [^ ,;]*' "$out/synth.log" | tail -n 1)
if [[ $path =~ runs\ from\ ([^ ]+)\ to\ ([^ ,;]+) ]]; then
  echo "whole_path ${BASH_REMATCH[1]} to ${BASH_REMATCH[2]}" >> "$out/summary.txt"
  echo "synthesis: whole-design worst path from ${BASH_REMATCH[1]} to ${BASH_REMATCH[2]}"
elif [ -n "$kept" ]; then
  echo "synthesis: no whole-design worst path in $out/synth.log"
  status=1
fi

if [ -n "$kept" ] && [ "$whole" -lt 0 ]; then
  echo "synthesis: the whole design misses the clock by ${whole#-} ps"
  status=1
fi
exit "$status"
