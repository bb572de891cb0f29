#!/usr/bin/env bash
# Focusing generator testbench for one build (large or small)
set -euo pipefail

build=${1:?usage: run.sh large|small OUT_DIR [CASES]}
out=${2:?usage: run.sh large|small OUT_DIR [CASES]}
cases=${3:-}
: "${FOCUS_SIM:?FOCUS_SIM must hold the simulator command with top, parameters and seed}"
root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl=${FOCUS_RTL:-$root/rtl}

case $build in
  large) lanes=16 units=8 ;;
  small) lanes=8 units=4 ;;
  *) echo "unknown build $build" >&2; exit 2 ;;
esac

mkdir -p "$out"
python3 "$root/dv/tb/focus/gen_focus.py" --lanes "$lanes" --units "$units" --out "$out" \
  ${cases:+--cases "$cases"}

files="$out/files.f"
: > "$files"
for f in dwd_focus dwd_block_planner dwd_planner_rows dwd_planner_virtual dwd_planner_issue dwd_sqrt_pool \
         dwd_sqrt_unit dwd_add_select dwd_span_step dwd_span_queue dwd_delay_pair dwd_near_store dwd_span_scheduler dwd_delay_stepper \
         dwd_focus_eval dwd_focus_mult dwd_focus_delay dwd_focus_divider dwd_focus_convert dwd_fifo \
         dwd_tag_fifo dwd_ram_sp dwd_ram_1r1w; do
  echo "$rtl/$f.v" >> "$files"
done
echo "$root/dv/checkers/dwd_focus_checker.sv" >> "$files"
echo "$root/dv/checkers/dwd_stepper_checker.sv" >> "$files"
echo "$root/dv/tb/focus/tb_focus.sv" >> "$files"

# The testbench ends with PASS only when every header and delay matched
$FOCUS_SIM -f "$files" "+incdir+$rtl/include" "+dir=$out" ${FOCUS_PLUSARGS:-} 2>&1 | tee "$out/sim.log"
status=${PIPESTATUS[0]}
if [ "$status" -ne 0 ] || ! grep -q '^PASS$' "$out/sim.log"; then
  echo "focus $build: FAIL" >&2
  exit 1
fi
echo "focus $build: PASS"
