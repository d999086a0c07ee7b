#!/usr/bin/env bash
# Equivalence of a netlist with the RTL

set -u

if [ $# -ne 1 ]; then
    echo "usage: tools/equiv.sh WORK_DIR" >&2
    exit 5
fi

for name in EQUIV_ROOT EQUIV_TOP EQUIV_FILELIST EQUIV_LIBS EQUIV_NETLIST; do
    if [ -z "${!name:-}" ]; then
        echo "equiv: $name is not set" >&2
        exit 5
    fi
done
EQUIV_DEFINES=${EQUIV_DEFINES:-}
EQUIV_HINTS=${EQUIV_HINTS:-}
EQUIV_BUDGET_S=${EQUIV_BUDGET_S:-1800}
SYNTH_TOOL=${SYNTH_TOOL:-gatesyn}
EQUIV_TOOL=${EQUIV_TOOL:-eqcheck}

# Start from an empty work folder, with the inputs one level below it
work=$1
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)
inputs=$work/in

# Copy the inputs, because the checker takes no path through a link
echo "equiv: copying the netlist $EQUIV_NETLIST"
cp "$EQUIV_NETLIST" "$inputs/net.v" || exit 5
lib_list=""
for lib in $EQUIV_LIBS; do
    base=$(basename "$lib" .gz)
    case $lib in
        *.gz) gzip -dc "$lib" > "$inputs/$base" || exit 5 ;;
        *) cp "$lib" "$inputs/$base" || exit 5 ;;
    esac
    lib_list="$lib_list${lib_list:+, }'in/$base'"
done
hint_list=""
index=0
for hint in $EQUIV_HINTS; do
    index=$((index + 1))
    if [ -d "$hint" ]; then
        cp -r "$hint" "$inputs/hint$index" || exit 5
        hint_list="$hint_list${hint_list:+, }'in/hint$index'"
    else
        cp "$hint" "$inputs/hint$index.$(basename "$hint")" || exit 5
        hint_list="$hint_list${hint_list:+, }'in/hint$index.$(basename "$hint")'"
    fi
done

# Write the reference from the RTL, with the memory macros as boxes
echo "equiv: writing the reference of $EQUIV_TOP"
ref_args=(ref --top "$EQUIV_TOP" -o "$inputs/ref.v" --findings "$work/ref.findings")
for lib in $EQUIV_LIBS; do
    ref_args+=(--lib "$lib")
done
for define in $EQUIV_DEFINES; do
    ref_args+=(-D "$define")
done
ref_args+=(-f "$EQUIV_FILELIST")
(cd "$EQUIV_ROOT" && $SYNTH_TOOL "${ref_args[@]}") > "$work/ref.log" 2>&1
status=$?
if [ $status -ne 0 ] || [ ! -f "$inputs/ref.v" ]; then
    tail -20 "$work/ref.log"
    echo "equiv: no reference was written"
    exit 4
fi

# Report what the reference leaves open
if grep -qE '^(x|z|undriven|full_case|parallel_case|latch|async|stop)\b' "$work/ref.findings"; then
    echo "equiv: findings of the reference to review (unknown values are held free):"
    grep -E '^(x|z|undriven|full_case|parallel_case|latch|async|stop)\b' "$work/ref.findings" | head -20
fi

# Write the job
{
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$EQUIV_TOP'"
    echo "verilog_design2_top: '$EQUIV_TOP'"
    echo "liberty_files: [$lib_list]"
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
    echo "clock: ['clk']"
    if [ -n "$hint_list" ]; then
        echo "hints: [$hint_list]"
    fi
    echo "budget_wall_s: $EQUIV_BUDGET_S"
    echo "report_json: 'report.json'"
    echo "log_file: 'check.log'"
    echo "trace_vcd: 'difference.vcd'"
} > "$work/job.yaml"

# Run the check in the work folder
echo "equiv: checking $(basename "$EQUIV_NETLIST") against the RTL, budget ${EQUIV_BUDGET_S} s"
start=$(date +%s)
(cd "$work" && $EQUIV_TOOL --config job.yaml) > "$work/eqcheck.out" 2>&1
status=$?
end=$(date +%s)
tail -15 "$work/eqcheck.out"
echo "equiv: exit $status after $((end - start)) s"
case $status in
    0) echo "equiv: equivalent" ;;
    1) echo "equiv: NOT equivalent, see $work/check.log" ;;
    2) echo "equiv: no answer within the budget, which is a failure" ;;
    *) echo "equiv: the check did not run, see $work/eqcheck.out" ;;
esac
exit $status
