#!/usr/bin/env bash
# Lay out one build and check it for sign-off
set -eu -o pipefail

top=$1
list=syn/$top.f
[ -f "$list" ] || list=rtl/$top.f
work=$PWD/build/pnr/$top
logs=$work/logs/asap7/$top/base
results=$work/results/asap7/$top/base
reports=$work/reports/asap7/$top/base
flow=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk"
	SYNTH_TOP="$top" SYNTH_FILE_LIST="$PWD/$list" WORK_HOME="$work")
mkdir -p "$work"

# Run the flow up to the final report, without GDS. The final SDC, which the
# check loads, is written only by the finish target, so ask for it by name.
start=$SECONDS
for step in synth floorplan place cts route "$logs/6_report.log" "$results/6_final.sdc"; do
	echo "pnr: $top: ${step##*/}"
	if ! /usr/bin/time -a -o "$work/time.log" -f "$step %e s %M kB" "${flow[@]}" "$step" >> "$work/flow.log" 2>&1; then
		grep -E "^(ERROR|Error)|\[ERROR" "$work/flow.log" | tail -n 20
		echo "pnr: $top: failed at ${step##*/}, log in $work/flow.log"
		exit 1
	fi
done
echo "pnr: $top: flow took $((SECONDS - start)) s"

# Time both corners on the extracted layout
echo "pnr: $top: check"
if ! "${flow[@]}" run RUN_SCRIPT="$PWD/syn/pnr_check.tcl" RUN_LOG_NAME_STEM=7_check > "$work/check.log" 2>&1; then
	tail -n 20 "$work/check.log"
	echo "pnr: $top: check failed, log in $work/check.log"
	exit 1
fi

# Count router violations in the DRC report, else take the router's last count
drc=
if [ -f "$reports/5_route_drc.rpt" ]; then
	drc=$(grep -c "^violation type" "$reports/5_route_drc.rpt" || true)
elif [ -f "$logs/5_2_route.log" ]; then
	drc=$(sed -n 's/.*Number of violations = \([0-9]*\).*/\1/p' "$logs/5_2_route.log" | tail -n 1)
fi

# Gather the figures and fail on any missing or failed condition
awk -v top="$top" -v drc="$drc" '
	/^check: parasitics extracted/ { extracted = 1 }
	/^check: cells / { cells = $3 }
	/^check: macros / { macros = $3 }
	/^check: unrouted / { unrouted = $3 }
	/^check: corners / { corners = substr($0, 16) }
	/^check: timing / { wns[$3] = $4; tns[$3] = $5; hold[$3] = $6 }
	END {
		failed = 0
		if (!extracted) { print "pnr: " top ": no extracted parasitics"; failed = 1 }
		if (cells == "" || macros == "") { print "pnr: " top ": cell count missing"; failed = 1 }
		if (unrouted == "") { print "pnr: " top ": routing check missing"; failed = 1 }
		else if (unrouted > 0) { print "pnr: " top ": " unrouted " nets not routed"; failed = 1 }
		if (drc == "") { print "pnr: " top ": DRC report missing"; failed = 1 }
		else if (drc > 0) { print "pnr: " top ": " drc " DRC violations"; failed = 1 }
		line = sprintf("pnr: %s: %s cells, %s macros, %s, %s DRC", top, cells, macros,
			unrouted == 0 && unrouted != "" ? "routed" : "not routed", drc)
		if (corners == "") { print "pnr: " top ": corner list missing"; failed = 1 }
		count = split(corners, corner, " ")
		for (i = 1; i <= count; i++) {
			c = corner[i]
			if (!(c in wns)) { print "pnr: " top ": timing at " c " missing"; failed = 1; continue }
			line = line sprintf(", %s setup %s TNS %s hold %s", c, wns[c], tns[c], hold[c])
			if (wns[c] < 0) { print "pnr: " top ": setup fails at " c; failed = 1 }
			if (hold[c] < 0) { print "pnr: " top ": hold fails at " c; failed = 1 }
		}
		print line
		print "pnr: " top ": " (failed ? "failed" : "passed")
		exit failed
	}' "$work/check.log"
