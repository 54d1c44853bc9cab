#!/usr/bin/env bash
# usage: syn/run_flow.sh DESIGN TARGET FILE...  (TARGET: synth or floorplan)
set -euo pipefail

design=$1
target=$2
shift 2
root=$(cd "$(dirname "$0")/.." && pwd)
work="$root/build/syn/$design"
mkdir -p "$work"

# Yosys' ABC hangs when TERM is unset or dumb and TMPDIR is 36 characters or
# longer, so its temporary files go to a short folder of their own.
tmp=$(mktemp -d /tmp/hk_syn.XXXXXX)
trap 'rm -rf "$tmp"' EXIT
export TMPDIR="$tmp"
export HK_ROOT="$root"
export DESIGN_NAME="$design"
export HK_SRC_FILES="$*"
export WORK_HOME="$work"
export NUM_CORES="${NUM_CORES:-4}"
# The flow's stages write files that its make rules do not name, so it runs
# one step at a time. Flags of a calling make (-j, -k) are not passed on.
flow=(env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL
  make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk")

# Flow
echo "$design: $target, log in build/syn/$design/flow_$target.log"
"${flow[@]}" "$target" >"$work/flow_$target.log" 2>&1 ||
  {
    tail -30 "$work/flow_$target.log"
    exit 1
  }

# Libraries of both corners, as the flow resolves them
HK_WC_LIBS=$("${flow[@]}" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
HK_BC_LIBS=$("${flow[@]}" print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')
export HK_WC_LIBS HK_BC_LIBS
export HK_NETLIST="$work/results/asap7/$design/base/1_2_yosys.v"
export HK_REPORT_DIR="$work"

# Timing
sta -no_init -exit "$root/syn/timing.tcl" >"$work/timing.rpt" 2>&1 ||
  {
    tail -20 "$work/timing.rpt"
    exit 1
  }
sed -n '/^summary/,$p' "$work/timing.rpt"
grep -m1 "Chip area" "$work/reports/asap7/$design/base/synth_stat.txt" || true
echo "report: build/syn/$design/timing.rpt"
