#!/bin/sh
# Build the top-level testbench if needed and run one case on one build
set -eu
usage() { echo "usage: dv/run_top.sh [--build large|small] [--seed N] [--state-seed N] CASE" >&2; exit 2; }

build=large
seed=""
case_file=""
while [ $# -gt 0 ]; do
  case "$1" in
    --build) build="$2"; shift 2 ;;
    --seed) seed="$seed --seed $2"; shift 2 ;;
    --state-seed) seed="$seed --state-seed $2"; shift 2 ;;
    -*) usage ;;
    *) case_file="$1"; shift ;;
  esac
done
[ -n "$case_file" ] || usage
[ -f "$case_file" ] || { echo "no case file $case_file" >&2; exit 2; }
case "$build" in large|small) ;; *) usage ;; esac

root="$(cd "$(dirname "$0")/.." && pwd)"
case_path="$(cd "$(dirname "$case_file")" && pwd)/$(basename "$case_file")"
build_dir="${BUILD_DIR:-build}"
case "$build_dir" in /*) ;; *) build_dir="$root/$build_dir" ;; esac
make -s -C "$root" "dv-top-$build"
cd "$build_dir/dv_top/$build"
# shellcheck disable=SC2086
exec ./Vdwd_top --case "$case_path" $seed
