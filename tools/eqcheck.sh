#!/usr/bin/env bash
# Netlist against RTL in eqcheck

set -u

run_dir=$1
netlist=$2
stages=$3
shift 3
libraries=("$@")

: "${TOP:?}" "${RTL_LIST:?}" "${CLOCKS:?}"
: "${MACRO_CELLS:=}" "${WALL_S:=3600}" "${THREADS:=4}"
: "${GATESYN:=gatesyn}" "${EQCHECK:=eqcheck}"

fail() {
  echo "eqcheck: $*" >&2
  exit 1
}

quote_list() {
  local item text=""
  for item in "$@"; do
    text="$text${text:+, }'$item'"
  done
  echo "[$text]"
}

[ -f "$netlist" ] || fail "no netlist at $netlist"
[ -f "$RTL_LIST" ] || fail "no file list at $RTL_LIST"

# Start from an empty run folder
rm -rf "$run_dir"
mkdir -p "$run_dir/ref" "$run_dir/net" || fail "cannot make $run_dir"
run_dir=$(cd "$run_dir" && pwd -P)
echo "eqcheck: proving $netlist in $run_dir"

# Write the reference from the RTL
box_options=()
macro_libraries=()
for cell in $MACRO_CELLS; do
  box_options+=(--blackbox "$cell")
  for library in "${libraries[@]}"; do
    case $(basename "$library") in
      "$cell".lib | "$cell".lib.gz) macro_libraries+=(--lib "$library") ;;
    esac
  done
done
echo "eqcheck: writing the reference of $TOP from $RTL_LIST"
"$GATESYN" ref --top "$TOP" "${macro_libraries[@]}" "${box_options[@]}" \
  -o "$run_dir/ref/ref.v" --findings "$run_dir/ref/ref.found" -f "$RTL_LIST" \
  > "$run_dir/ref/ref.log" 2>&1 || { cat "$run_dir/ref/ref.log"; fail "the reference was not written"; }

# Let an x of the RTL take any value, and refuse a latch or a reference
# that was not written
golden_x=free
open_kinds=$(awk '$1 ~ /^(x|z|undriven|full_case|parallel_case)$/ { print $1 }' "$run_dir/ref/ref.found" | sort | uniq -c)
if [ -n "$open_kinds" ]; then
  golden_x=dont_care
  echo "eqcheck: the RTL leaves values open, so an x of the reference may take any value:"
  echo "$open_kinds"
fi
stops=$(awk '$1 ~ /^(stop|latch)$/' "$run_dir/ref/ref.found")
[ -z "$stops" ] || fail "the reference cannot be proved as it stands: $stops"

# Copy the inputs one folder below the run folder, as eqcheck requires
cp "$netlist" "$run_dir/net/" || fail "cannot copy $netlist"
hints=""
if [ -d "$stages" ]; then
  cp -r "$stages" "$run_dir/stages" || fail "cannot copy $stages"
  hints="hints: ['stages']"
  echo "eqcheck: synthesis stages from $stages as hints"
else
  echo "eqcheck: no synthesis stages at $stages, proving without hints"
fi

# Write the job. The control rule finds no partner for a reset synchronizer
# stage that drives clears, so it is replaced by the plain-control check:
# clocks reach the flip-flops through buffers and inverters alone, and
# clears come from the reset input or its synchronizer.
netlist_file=net/$(basename "$netlist")
read -r -a clocks <<< "$CLOCKS"
cat > "$run_dir/job.yaml" <<EOF
input_paths:
  - ['ref/ref.v', 'ref/ref.v.boxes']
  - ['$netlist_file', 'ref/ref.v.boxes']
verilog_design1_top: '$TOP'
verilog_design2_top: '$TOP'
liberty_files: $(quote_list "${libraries[@]}")
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: $(quote_list "${clocks[@]}")
$hints
control_rule: off
controls: plain
threads: $THREADS
budget_wall_s: $WALL_S
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF

# Run the proof, with a guard in case the budget is not kept
echo "eqcheck: running for at most $WALL_S s on $THREADS threads"
start=$(date +%s)
(cd "$run_dir" && timeout --kill-after=60 $((WALL_S + 300)) "$EQCHECK" --config job.yaml)
status=$?
elapsed=$(($(date +%s) - start))

case $status in
  0) verdict="equivalent" ;;
  1) verdict="not equivalent" ;;
  2) verdict="no answer" ;;
  3) verdict="the netlist was refused" ;;
  4) verdict="the job, a library or the reference was refused" ;;
  124 | 137) verdict="stopped by the guard after $((WALL_S + 300)) s" ;;
  *) verdict="the tool could not run" ;;
esac
echo "eqcheck: $verdict (exit $status) after $elapsed s, report in $run_dir/report.json"
[ $status -eq 0 ] || exit 1
