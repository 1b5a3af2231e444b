#!/bin/bash
# Job file for eqcheck of one routed unit or one part of it
#
# tools/eqcheck_job.sh TOP LIB... > eq.yaml
# The job runs in the unit's synthesis folder, or in the part's folder, with
# its inputs in in/. EQCHECK_THREADS and EQCHECK_BUDGET_S (wall seconds)
# override 4 and 1800. EQCHECK_HINTS names the hints folder (in/st by
# default); set it empty for a part, whose netlist the stages do not hold.
# EQCHECK_CLOCKS lists the clocks (clk_i by default); set it empty for a part
# without registers, because a clock that the golden lacks is refused.
set -euo pipefail

unit=$1
shift
hints=${EQCHECK_HINTS-in/st}
clocks=${EQCHECK_CLOCKS-clk_i}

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
if [ -n "$clocks" ]; then
  echo "clock: [$(echo "$clocks" | sed "s/[^ ][^ ]*/'&'/g; s/ /, /g")]"
fi
if [ -n "$hints" ]; then
  echo "hints: ['$hints']"
fi
echo "report_json: eq_report.json"
echo "log_file: eq.log"
echo "budget_wall_s: ${EQCHECK_BUDGET_S:-1800}"
echo "threads: ${EQCHECK_THREADS:-4}"
