#!/bin/bash
# equivalence of two rtl trees: words are the top module, its parameters (-
# for none), the submodules kept as black boxes (- for none), the gold rtl
# folder with its sources, the new rtl folder with its sources and the
# working folder; sources are one word each, separated by spaces. The new
# tree is synthesized and checked against the reference written from the
# gold tree, within EQ_BUDGET seconds on EQ_THREADS threads. Exit 0 only when
# proved equivalent, and the outcome in WORK/result
set -euo pipefail
top=$1
parameters=$2
blackboxes=$3
gold=$(realpath "$4")
gold_sources=$5
new=$(realpath "$6")
new_sources=$7
budget=${EQ_BUDGET:-900}
threads=${EQ_THREADS:-1}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

options=(--top "$top")
[ "$parameters" = - ] || for parameter in $parameters; do options+=(-G "$parameter"); done
[ "$blackboxes" = - ] || for box in $blackboxes; do options+=(--blackbox "$box"); done
[ "$blackboxes" = - ] || options+=(--boxes-by-parameters)
libs=$(ls "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib)
lib_options=()
for lib in $libs; do lib_options+=(--lib "$lib"); done

# inputs one folder below the working folder, which must not be a link
mkdir -p "$8"
work=$(realpath "$8")
rm -rf "$work/in"
mkdir -p "$work/in"
cd "$work"
rm -f result

status=0
"${GATESYN:-gatesyn}" "${options[@]}" "${lib_options[@]}" --same-polarity --stages in/stages -o in/gate.v \
  $(printf "$new/%s " $new_sources) > synth.log 2>&1 || status=$?
[ $status = 0 ] || { echo "no answer, synthesis exit $status" > result; exit 2; }
"${GATESYN:-gatesyn}" ref "${options[@]}" -o in/ref.v --findings ref_findings.txt \
  $(printf "$gold/%s " $gold_sources) > ref.log 2>&1 || status=$?
[ $status = 0 ] || { echo "no answer, reference exit $status" > result; exit 2; }
touch in/ref.v.boxes

cat > job.yaml <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/gate.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$(printf "'%s', " $libs | sed 's/, $//')]
mode: replace
golden_x: free
coarse_cells: true
clock: ['i_clk']
reset: {i_rst_n: 0}
reset_cycles: 2
hints: ['in/stages']
budget_wall_s: $budget
threads: $threads
report_json: report.json
log_file: eqcheck.log
JOB
"${EQCHECK:-eqcheck}" --config job.yaml > eqcheck.out 2>&1 || status=$?
case $status in
  0) echo equivalent ;;
  1) echo not equivalent ;;
  *) echo "no answer, exit $status" ;;
esac > result
exit $status
