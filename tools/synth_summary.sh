#!/usr/bin/env bash
# Summary of one gatesyn run

# Print the figures of a run folder and fail where the clock is missed or a
# report is missing. FLOW-040 is gatesyn's estimate after layout, the worst
# slack of report_checks is timed before any repair with wires by fan-out.
set -uo pipefail
dir=$1
label=$2
log=$dir/synth.log
status=0

for report in results.txt worst_slack.txt endpoints.txt area.txt; do
  if [[ ! -s $dir/$report ]]; then
    echo "synth: $label FAILED, $report is missing"
    exit 1
  fi
done

estimate=$(grep -o 'FLOW-040\] .*' "$log" | head -1)
if [[ -z $estimate ]]; then
  echo "synth: $label FAILED, the log has no FLOW-040 estimate"
  exit 1
fi

cells=$(awk '$1 == "cells" {print $2}' "$dir/results.txt")
registers=$(awk '$1 == "registers" {print $2}' "$dir/results.txt")
area=$(awk '$1 == "area" {print $2}' "$dir/area.txt")
slack=$(awk '$1 == "worst" && $2 == "slack" {print $3}' "$dir/worst_slack.txt")
echo "synth: $label: $cells cells, $registers registers, area $area"
echo "synth: $label: worst setup slack $slack ps before repair"
echo "synth: $label: estimate after layout: ${estimate#FLOW-040\] }"
echo "synth: $label: worst endpoints"
head -5 "$dir/endpoints.txt" | sed 's/^/    /'

if [[ $estimate != *" is met "* ]]; then
  echo "synth: $label MISSES the clock by the estimate after layout"
  status=1
fi
exit $status
