#!/usr/bin/env bash
# Synthesize and time one build
set -eu -o pipefail

top=$1
list=syn/$top.f
[ -f "$list" ] || list=rtl/$top.f
work=$PWD/build/synth/$top
results=$work/results/asap7/$top/base
reports=$work/reports/asap7/$top/base
flow=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk"
	SYNTH_TOP="$top" SYNTH_FILE_LIST="$PWD/$list" WORK_HOME="$work")
mkdir -p "$work"

# Synthesize
echo "synth: $top: yosys on $list"
if ! "${flow[@]}" synth > "$work/flow.log" 2>&1; then
	grep -E "^(ERROR|Error)" "$work/flow.log" | head -n 20

	# Show the frontend errors, which the flow log leaves out
	if grep -q "Design elaboration failed" "$work/flow.log"; then
		yosys -p "read_slang -D SYNTHESIS -D ISZ_ASAP7_MACROS --compat=vcs --ignore-assertions --top $top -F $list syn/macros/*.sv" 2>&1 |
			grep -A3 "error:" | tee "$work/elab_errors.txt"
	fi
	echo "synth: $top: failed, log in $work/flow.log"
	exit 1
fi
awk -v top="$top" '
	/^=== / { macros = "" }
	/ cells$/ { cells = $1 }
	/ fake/ { macros = macros sprintf(" %d %s", $1, $3) }
	END { print "synth: " top ": " cells " cells, macros:" (macros ? macros : " none") }' \
	"$reports/synth_stat.txt"

# List inferred memories over the macro limit
python3 "$FLOW_HOME/scripts/mem_dump.py" --max-bits 4096 "$results/mem.json" \
	> "$work/memories.txt" 2>&1 || echo "synth: $top: memories over 4096 bits built from cells, see $work/memories.txt"

# Time at the slow corner
echo "synth: $top: sta"
LIB_FILES=$("${flow[@]}" -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p') \
	NETLIST="$results/1_2_yosys.v" TOP="$top" SDC_FILE="$PWD/syn/constraints.sdc" \
	sta -no_splash -exit syn/sta.tcl > "$work/sta.log" 2>&1 || {
	tail -n 20 "$work/sta.log"
	echo "synth: $top: sta failed"
	exit 1
}
grep -E "^(tns|wns|worst slack|failing|overloaded|without)" "$work/sta.log" | sed "s/^/synth: $top: /"
echo "synth: $top: report in $work/sta.log"
