#!/usr/bin/env bash
# Run the OpenROAD flow on one design up to a flow target, then time the result.
# usage: syn/run_flow.sh DESIGN TARGET FILE...   (TARGET: synth, floorplan, route, finish)
set -euo pipefail
design=$1
target=$2
shift 2
root=$(cd "$(dirname "$0")/.." && pwd)
work="$root/build/syn/$design"
mkdir -p "$work"
export TMPDIR=/tmp
export HK_ROOT="$root"
export DESIGN_NAME="$design"
export HK_SRC_FILES="$*"
export WORK_HOME="$work"
export NUM_CORES="${NUM_CORES:-$(nproc)}"
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" "$target" \
  > "$work/flow_$target.log" 2>&1 || { tail -30 "$work/flow_$target.log"; exit 1; }
netlist=$(ls "$work"/results/asap7/"$design"/base/1_synth.v 2>/dev/null || ls "$work"/results/asap7/"$design"/base/1_2_yosys.v)
export HK_NETLIST="$netlist"
export HK_LIBS
HK_LIBS=$(ls "$FLOW_HOME"/platforms/asap7/lib/NLDM/*RVT_SS*.lib* "$FLOW_HOME"/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib | tr '\n' ' ')
sta -no_init -exit "$root/syn/timing.tcl" > "$work/timing.rpt" 2>&1 || { tail -20 "$work/timing.rpt"; exit 1; }
grep -E "^(worst|group|tns|cells|area)" "$work/timing.rpt" || true
echo "report: build/syn/$design/timing.rpt"
