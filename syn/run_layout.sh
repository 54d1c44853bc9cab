#!/usr/bin/env bash
# usage: syn/run_layout.sh NAME FILELIST [STAGE]  (STAGE: a flow target, finish by default)
#
# NAME is the layout's name and, unless HK_TOP names another, its top module.
# HK_TOP_PARAMS sets parameters of the top module ("NAME VALUE ..."), so a
# shipped module is laid out at the parameters one build gives it.
# HK_STAGE_REPORTS lists snapshots to report with syn/stage_report.tcl after
# the flow (3_place, 4_1_pre_repair_hold_setup, 4_1_cts).
set -euo pipefail

name=$1
filelist=$2
stage=${3:-finish}
design=${HK_TOP:-$name}
root=$(cd "$(dirname "$0")/.." && pwd)
work="$root/build/pnr/$name"

# Every layout starts from an empty work folder, because the flow's make
# rules do not see a change of the constraints or of config.mk. RESUME=1
# goes on in the existing folder from the last stage the flow finished.
if [ "${RESUME:-0}" = 1 ]; then
  [ -d "$work/results" ] || {
    echo "$name: no earlier layout in build/pnr/$name to resume"
    exit 1
  }
  if [ -f "$work/flow.log" ]; then
    mv -f "$work/flow.log" "$work/flow_before_resume.log"
  fi
else
  rm -rf "$work"
fi
mkdir -p "$work"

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

# Yosys' ABC hangs when TERM is unset or dumb and TMPDIR is 36 characters or
# longer, so its temporary files go to a short folder of their own.
tmp=$(mktemp -d /tmp/hk_pnr.XXXXXX)
trap 'rm -rf "$tmp"' EXIT
export TMPDIR="$tmp"
export HK_ROOT="$root"
export DESIGN_NAME="$design"
export HK_LAYOUT_NAME="$name"
export VERILOG_TOP_PARAMS="${HK_TOP_PARAMS:-}"
export HK_SRC_FILES="${sources[*]}"
export WORK_HOME="$work"
export NUM_CORES="${NUM_CORES:-2}"
# The flow's stages write files that its make rules do not name, so it runs
# one step at a time. Flags of a calling make (-j, -k) are not passed on.
flow=(env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL
  make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk")

# Layout, metrics and corner checks
if [ "${RESUME:-0}" != 1 ]; then
  git -C "$root" rev-parse --short HEAD >"$work/commit.txt"
  git -C "$root" status --porcelain -- rtl syn >>"$work/commit.txt"
  echo "top $design ${HK_TOP_PARAMS:-}" >>"$work/commit.txt"
fi
echo "$name: layout of $design from $filelist to $stage, log in build/pnr/$name/flow.log"
failed() {
  tail -30 "$work/flow.log"
  exit 1
}

# Stage reports, each in reports/asap7/NAME/base/hk_stage_<snapshot>.txt
stage_reports() {
  local reports="$work/reports/asap7/$name/base"
  local snapshot
  for snapshot in ${HK_STAGE_REPORTS:-}; do
    export HK_STAGE=$snapshot
    "${flow[@]}" run RUN_SCRIPT="$root/syn/stage_report.tcl" RUN_LOG_NAME_STEM="hk_stage_$snapshot" \
      >"$reports/hk_stage_$snapshot.txt" 2>&1 ||
      {
        tail -30 "$reports/hk_stage_$snapshot.txt"
        exit 1
      }
    grep -q '^stage report end' "$reports/hk_stage_$snapshot.txt" ||
      {
        echo "$name: stage report of $snapshot has no end line"
        exit 1
      }
  done
}

# A layout with stage reports takes them after the clock tree, so that they
# exist even when a later stage fails
if [ -n "${HK_STAGE_REPORTS:-}" ] && [ "$stage" = finish ]; then
  "${flow[@]}" cts >"$work/flow.log" 2>&1 || failed
  stage_reports
fi
{
  if [ "$stage" = finish ]; then
    "${flow[@]}" finish &&
      "${flow[@]}" metadata-generate &&
      "${flow[@]}" run RUN_SCRIPT="$root/syn/layout_checks.tcl" RUN_LOG_NAME_STEM=7_hk_checks
  else
    "${flow[@]}" "$stage"
  fi
} >>"$work/flow.log" 2>&1 || failed
if [ -z "${HK_STAGE_REPORTS:-}" ] || [ "$stage" != finish ]; then
  stage_reports
fi
echo "$name: done"
