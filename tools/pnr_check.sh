#!/usr/bin/env bash
# Sign-off checks of one routed unit: pnr_check.sh UNIT WORK_HOME
# Fails on an unrouted net, a router DRC violation, negative setup or hold
# slack at either corner, or any report, section or figure that is missing or
# cannot be read.
set -uo pipefail

unit=$1
work=$2
tools=$(cd "$(dirname "$0")" && pwd)
syn=$(cd "$tools/../syn" && pwd)
platform=$FLOW_HOME/platforms/asap7
logs=$work/logs/asap7/$unit/base
reports=$work/reports/asap7/$unit/base
results=$work/results/asap7/$unit/base
failed=0

fail() {
  echo "pnr_check: $unit: FAIL: $*"
  failed=1
}

# Test that a figure is a finite number at or above zero
non_negative() {
  python3 -c "import math, sys; v = float(sys.argv[1]); sys.exit(not (math.isfinite(v) and abs(v) < 1e20 and v >= 0))" "$1" 2>/dev/null
}

echo "pnr_check: $unit: reading $work"

# Read the flow's metrics of the route and of the final report
if ! metrics=$(python3 - "$logs/5_2_route.json" "$logs/6_report.json" <<'PY'
import json, sys
route = json.load(open(sys.argv[1]))
final = json.load(open(sys.argv[2]))
keys = [
    (route, "detailedroute__route__drc_errors"),
    (final, "finish__timing__setup__ws"),
    (final, "finish__timing__hold__ws"),
    (final, "finish__design__instance__count__stdcell"),
    (final, "finish__design__instance__area__stdcell"),
    (final, "finish__design__instance__count__macros"),
    (final, "finish__design__instance__utilization"),
]
missing = [key for table, key in keys if key not in table]
if missing:
    sys.exit("missing " + " ".join(missing))
print(" ".join(str(table[key]) for table, key in keys))
PY
); then
  fail "the flow's metrics ($logs/5_2_route.json, $logs/6_report.json) are missing or incomplete"
  metrics="- - - - - - -"
fi
read -r drc setup_ws hold_ws cells area macros utilization <<<"$metrics"
echo "pnr_check: $unit: cells $cells area $area macros $macros utilization $utilization"
echo "pnr_check: $unit: worst of the flow: setup $setup_ws hold $hold_ws"

# Router DRC: the route's count and the violations listed in its report
if [ "$drc" != "0" ] && [ "$drc" != "-" ]; then
  fail "the router ends with $drc DRC violations"
fi
if [ ! -f "$reports/5_route_drc.rpt" ]; then
  fail "the router's DRC report $reports/5_route_drc.rpt is missing"
else
  listed=$(grep -c '^violation type:' "$reports/5_route_drc.rpt")
  if [ "$listed" -ne 0 ]; then
    fail "the router's DRC report lists $listed violations"
  fi
  echo "pnr_check: $unit: router DRC violations: count $drc, listed $listed"
fi

# Sections of the final report, each corner among them
finish=$reports/6_finish.rpt
if [ ! -f "$finish" ]; then
  fail "the final report $finish is missing"
else
  for section in "report_tns" "report_wns" "report_worst_slack" \
    "report_checks -path_delay min" "report_checks -path_delay max" \
    "setup_violation_count" "hold_violation_count"; do
    grep -qx "finish $section" "$finish" || fail "section '$section' is missing from the final report"
  done
  for corner in WC BC; do
    grep -q "^Corner: $corner\$" "$finish" || fail "corner $corner is missing from the final report"
  done
  for kind in setup hold; do
    count=$(grep -A3 -x "finish ${kind}_violation_count" "$finish" | sed -n "s/^$kind violation count \([0-9]*\)\$/\1/p")
    if [ -z "$count" ]; then
      fail "no $kind violation count in the final report"
    elif [ "$count" -ne 0 ]; then
      fail "the final report counts $count $kind violations"
    fi
  done
fi

# Setup and hold at each corner, timed again on the routed unit
corners=""
if [ -f "$results/6_final.odb" ]; then
  corners=$(LAYOUT_RESULTS=$results LAYOUT_SDC=$syn/pnp_top.sdc PLATFORM_DIR=$platform LAYER_PARASITICS_FILE=$tools/pnr_load.tcl \
    laypnr -exit "$syn/pnr_corners.tcl" 2>&1 | sed -n 's/^pnr_corners: //p')
else
  fail "the routed database $results/6_final.odb is missing"
fi
for corner in WC BC; do
  line=$(grep "^$corner setup " <<<"$corners")
  if [[ ! $line =~ ^$corner\ setup\ ([^ ]+)\ hold\ ([^ ]+)$ ]]; then
    fail "no setup and hold slack at corner $corner"
    continue
  fi
  setup=${BASH_REMATCH[1]}
  hold=${BASH_REMATCH[2]}
  echo "pnr_check: $unit: corner $corner setup $setup hold $hold"
  non_negative "$setup" || fail "setup slack $setup at corner $corner"
  non_negative "$hold" || fail "hold slack $hold at corner $corner"
done
ports=$(grep "^ports " <<<"$corners")
echo "pnr_check: $unit: ${ports:-no port clock line}"
[[ $ports == "ports held: "* ]] || fail "the port clock does not hold the premise of the minimum port delays"

# Nets without a wire, then opens and dead ends by metal
unrouted=""
wiring=""
if [ -f "$results/6_final.odb" ]; then
  unrouted=$(LAYOUT_ODB=$results/6_final.odb laypnr -exit "$syn/pnr_unrouted.tcl" 2>&1 | grep '^pnr_unrouted:')
  wiring=$(LAYOUT_ODB=$results/6_final.odb laypnr -exit "$tools/pnr_wiring.tcl" 2>&1 | grep '^pnr_wiring:')
fi
grep 'no wire on' <<<"$unrouted"
nets=$(sed -n 's/^pnr_unrouted: \([0-9]*\) unrouted of [0-9]* signal nets$/\1/p' <<<"$unrouted")
faults=$(sed -n 's/^pnr_wiring: \([0-9]*\) faults$/\1/p' <<<"$wiring")
if [ -z "$nets" ]; then
  fail "the count of unrouted nets did not run"
elif [ "$nets" != "0" ]; then
  fail "$nets nets are not routed"
fi
if [ -z "$faults" ]; then
  fail "the wiring check did not run"
elif [ "$faults" != "0" ]; then
  fail "$faults wiring faults (opens, dead ends or rings)"
fi
[ -n "$nets$faults" ] && echo "pnr_check: $unit: unrouted nets ${nets:-?}, wiring faults ${faults:-?}"

# Give the run time and peak memory of the layout steps
python3 - "$logs" <<'PY'
import glob, re, sys
seconds = 0.0
peak = 0
for path in glob.glob(sys.argv[1] + "/*.log"):
    for line in open(path, errors="replace"):
        found = re.match(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB", line)
        if found:
            hours, minutes, secs, kb = found.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak = max(peak, int(kb))
print(f"pnr_check: layout steps {seconds / 60:.1f} min, peak memory {peak / 1048576:.1f} GB")
PY

if [ "$failed" -eq 0 ]; then
  echo "pnr_check: $unit passed"
else
  echo "pnr_check: $unit failed"
fi
exit "$failed"
