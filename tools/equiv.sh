#!/bin/sh
# Prove a netlist equal to its RTL with eqcheck, for the equiv target. The
# reference, its findings and the inner stages come from the synthesis run
# (synth.tcl with stages=), so both sides stem from the same sources.
#
# usage: tools/equiv.sh TOP FOLDER NETLIST SYNTH_FOLDER 'LIBS'
set -eu
top="$1"; folder="$2"; netlist="$3"; synth="$4"; libs="$5"

for file in reference.v reference.v.boxes reference_findings.txt stages; do
  [ -e "$synth/$file" ] || { echo "equiv $top: FAILED, no $synth/$file (synthesize with stages)"; exit 4; }
done
[ -f "$netlist" ] || { echo "equiv $top: FAILED, no netlist $netlist"; exit 4; }

# Inputs one folder below the job, in a real path
mkdir -p "$folder/in"
folder="$(cd "$folder" && pwd -P)"
rm -rf "$folder/in/stages"
cp -r "$synth/stages" "$folder/in/stages"
cp "$synth/reference.v" "$folder/in/reference.v"
cp "$synth/reference.v.boxes" "$folder/in/reference.v.boxes"
cp "$netlist" "$folder/in/netlist.v"
lib_names=""
for lib in $libs; do
  name="$(basename "$lib" .gz)"
  case "$lib" in
    *.gz) gzip -dc "$lib" > "$folder/in/$name" ;;
    *) cp "$lib" "$folder/in/$name" ;;
  esac
  lib_names="$lib_names${lib_names:+, }'in/$name'"
done

# An x in the RTL may take any value in the netlist
golden_x=free
if grep -q -E '^(x|undriven|full_case|parallel_case) ' "$synth/reference_findings.txt"; then
  golden_x=dont_care
fi

{
  echo "input_paths:"
  echo "  - ['in/reference.v', 'in/reference.v.boxes']"
  echo "  - ['in/netlist.v', 'in/reference.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [$lib_names]"
  echo "mode: ${EQUIV_MODE:-replace}"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  if [ "${EQUIV_MODE:-replace}" = reset ]; then
    echo "reset: {rst_n: 0}"
    echo "reset_cycles: 2"
  fi
  echo "hints: ['in/stages']"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
  echo "budget_wall_s: ${EQUIV_WALL_S:-1800}"
  echo "threads: ${EQUIV_THREADS:-4}"
} > "$folder/job.yaml"

cd "$folder"
status=0
eqcheck --config job.yaml > run.log 2>&1 || status=$?
grep -E "Verdict|PASS|pass line" run.log | tail -n 3 || true
case $status in
  0) echo "equiv $top: equivalent (mode ${EQUIV_MODE:-replace}, golden_x $golden_x)" ;;
  1) echo "equiv $top: FAILED, not equivalent, see $folder/run.log" ;;
  2) echo "equiv $top: FAILED, no answer within the budget, see $folder/run.log" ;;
  *) echo "equiv $top: FAILED, the checker stopped with exit $status, see $folder/run.log" ;;
esac
exit $status
