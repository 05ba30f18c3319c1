#!/usr/bin/env bash
# Sign-off checks of one routed unit: pnr_check.sh UNIT WORK_HOME
# Every net routed, no router DRC violation, no negative setup or hold slack at
# either corner. Anything that cannot be read counts as a failure.
set -uo pipefail

unit=$1
work=$2
logs=$work/logs/asap7/$unit/base
reports=$work/reports/asap7/$unit/base
results=$work/results/asap7/$unit/base
failed=0

fail() {
  echo "pnr_check: $unit: $*"
  failed=1
}

# Read the flow's metrics
if ! metrics=$(python3 - "$logs/5_2_route.json" "$logs/6_report.json" <<'PY'
import json, sys
route = json.load(open(sys.argv[1]))
final = json.load(open(sys.argv[2]))
print(route["detailedroute__route__drc_errors"],
      final["finish__timing__setup__ws"],
      final["finish__timing__hold__ws"],
      final["finish__design__instance__count__stdcell"],
      final["finish__design__instance__area__stdcell"],
      final["finish__design__instance__count__macros"])
PY
); then
  fail "the flow's metrics are missing or unreadable"
  exit 1
fi
read -r drc setup_ws hold_ws cells area macros <<<"$metrics"
echo "pnr_check: $unit cells $cells area $area macros $macros drc $drc setup_ws $setup_ws hold_ws $hold_ws"

[ "$drc" = "0" ] || fail "$drc router DRC violations"
python3 -c "import sys; sys.exit(float('$setup_ws') < 0)" || fail "setup slack $setup_ws"
python3 -c "import sys; sys.exit(float('$hold_ws') < 0)" || fail "hold slack $hold_ws"

# Both corners timed in the final report
for corner in WC BC; do
  grep -q "^Corner: $corner" "$reports/6_finish.rpt" || fail "corner $corner is missing from the final report"
done

# Setup and hold at each corner
corners=$(LAYOUT_RESULTS=$results PLATFORM_DIR=$FLOW_HOME/platforms/asap7 \
  laypnr -exit "$(dirname "$0")/pnr_corners.tcl" 2>&1 | sed -n 's/^pnr_corners: //p')
for corner in WC BC; do
  line=$(grep "^$corner " <<<"$corners")
  if [ -z "$line" ]; then
    fail "no timing at corner $corner"
  else
    echo "pnr_check: $unit corner $line"
  fi
done

# Opens and dead ends by metal
wiring=$(LAYOUT_ODB=$results/6_final.odb laypnr -exit "$(dirname "$0")/pnr_wiring.tcl" 2>&1 | grep '^pnr_wiring:')
faults=$(sed -n 's/^pnr_wiring: \([0-9]*\) faults$/\1/p' <<<"$wiring")
if [ -z "$faults" ]; then
  fail "the wiring check did not run"
elif [ "$faults" != "0" ]; then
  fail "$faults wiring faults (opens, dead ends or rings)"
else
  echo "pnr_check: $unit every net routed, no wiring fault"
fi

[ "$failed" -eq 0 ] && echo "pnr_check: $unit passed"
exit "$failed"
