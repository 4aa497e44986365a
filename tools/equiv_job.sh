#!/bin/sh
# ==============================================================================
# equiv_job.sh
# Job file of eqcheck for one synthesized unit
# ==============================================================================
#
# sh tools/equiv_job.sh TOP CLOCK BUDGET_S THREADS GOLDEN_X LIBERTY... > JOB
#
# The job names its inputs relative to the run folder, with the reference, the
# netlist and the stages of synthesis in in/ one level below it. eqcheck
# refuses inputs that lie in the folder it runs in.

if [ $# -lt 6 ]; then
  echo "equiv_job.sh: TOP CLOCK BUDGET_S THREADS GOLDEN_X LIBERTY... expected" >&2
  exit 2
fi
top=$1
clock=$2
budget=$3
threads=$4
golden_x=$5
shift 5

libraries=""
for library in "$@"; do
  if [ ! -f "$library" ]; then
    echo "equiv_job.sh: no Liberty file $library" >&2
    exit 2
  fi
  libraries="$libraries${libraries:+, }'$library'"
done

# Mode replace: every power-up of the netlist must act as some power-up of the
# RTL, so registers that synthesis merged or moved need no pairing.
cat <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/${top}_syn.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libraries]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['$clock']
hints: ['in/stages']
budget_wall_s: $budget
threads: $threads
report_json: report.json
log_file: eqcheck.log
JOB
