#!/usr/bin/env bash
# Runs a cocotb testbench on Poppy: FILE_LIST TOP TIMESCALE [NAME=VALUE ...]
# The caller sets cocotb's own variables. Poppy exits 1 on a failed assertion or $error, while
# a failed cocotb test leaves the exit at 0, so the caller reads the results file as well.
set -euo pipefail

file_list=$1
top=$2
timescale=$3
shift 3

parameters=()
for parameter in "$@"; do
  parameters+=(-G "$parameter")
done

exec poppy sim -f "$file_list" --top "$top" --timescale "$timescale" "${parameters[@]}" \
  -vpi "$(cocotb-config --lib-name-path vpi icarus)"
