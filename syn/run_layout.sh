#!/usr/bin/env bash
# usage: syn/run_layout.sh DESIGN FILELIST [STAGE]  (STAGE: a flow target, finish by default)
set -euo pipefail

design=$1
filelist=$2
stage=${3:-finish}
root=$(cd "$(dirname "$0")/.." && pwd)
work="$root/build/pnr/$design"

# Every layout starts from an empty work folder, because the flow's make
# rules do not see a change of the constraints or of config.mk. RESUME=1
# goes on in the existing folder from the last stage the flow finished.
if [ "${RESUME:-0}" = 1 ]; then
  [ -d "$work/results" ] || {
    echo "$design: no earlier layout in build/pnr/$design to resume"
    exit 1
  }
  if [ -f "$work/flow.log" ]; then
    mv -f "$work/flow.log" "$work/flow_before_resume.log"
  fi
else
  rm -rf "$work"
fi
mkdir -p "$work/tmp"

# Sources
# Slang elaborates only the hierarchy under DESIGN_NAME, so a unit is read
# with the whole file list of its build and picks up every wrapper it uses.
sources=()
while read -r line; do
  case $line in
    '' | '#'*) ;;
    *) sources+=("$root/$line") ;;
  esac
done <"$root/$filelist"

export TMPDIR="$work/tmp"
export HK_ROOT="$root"
export DESIGN_NAME="$design"
export HK_SRC_FILES="${sources[*]}"
export WORK_HOME="$work"
export NUM_CORES="${NUM_CORES:-2}"
flow=(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk")

# Layout, metrics and corner checks
if [ "${RESUME:-0}" != 1 ]; then
  git -C "$root" rev-parse --short HEAD >"$work/commit.txt"
  git -C "$root" status --porcelain -- rtl syn >>"$work/commit.txt"
fi
echo "$design: layout from $filelist to $stage, log in build/pnr/$design/flow.log"
{
  if [ "$stage" = finish ]; then
    "${flow[@]}" finish &&
      "${flow[@]}" metadata-generate &&
      "${flow[@]}" run RUN_SCRIPT="$root/syn/layout_checks.tcl" RUN_LOG_NAME_STEM=7_hk_checks
  else
    "${flow[@]}" "$stage"
  fi
} >"$work/flow.log" 2>&1 ||
  {
    tail -30 "$work/flow.log"
    exit 1
  }
echo "$design: done"
