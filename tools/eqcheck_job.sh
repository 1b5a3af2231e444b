#!/bin/bash
# Job file for eqcheck of one routed unit
#
# tools/eqcheck_job.sh UNIT LIB... > eq.yaml
# The job runs in the unit's synthesis folder, with its inputs in in/.
# EQCHECK_THREADS and EQCHECK_BUDGET_S (wall seconds) override 4 and 1800.
set -euo pipefail

unit=$1
shift

echo "input_paths:"
echo "  - ['in/ref.v', 'in/ref.v.boxes']"
echo "  - ['in/net.v', 'in/ref.v.boxes']"
echo "verilog_design1_top: '$unit'"
echo "verilog_design2_top: '$unit'"
libs=""
for lib in "$@"; do
  libs="$libs${libs:+, }'$lib'"
done
echo "liberty_files: [$libs]"
echo "mode: replace"
echo "golden_x: free"
echo "coarse_cells: true"
echo "clock: ['clk_i']"
echo "hints: ['in/st']"
echo "report_json: eq_report.json"
echo "log_file: eq.log"
echo "budget_wall_s: ${EQCHECK_BUDGET_S:-1800}"
echo "threads: ${EQCHECK_THREADS:-4}"
