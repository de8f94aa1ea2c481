#!/bin/bash
# equivalence of one mutant proof: words are the proof name of
# dv/mutants/proofs.tsv, the unchanged rtl folder, the changed rtl folder and
# the working folder; exit 0 only when proved equivalent, and the outcome in
# WORK/result
set -euo pipefail
proof=$1
gold=$(realpath "$2")
mutant=$(realpath "$3")
budget=${MUTANT_PROOF_BUDGET:-300}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

IFS=$'\t' read -r _ _ top parameters blackboxes sources _ < <(awk -F'\t' -v proof="$proof" '$2 == proof' dv/mutants/proofs.tsv)
[ -n "${top:-}" ] || { echo "no proof $proof" >&2; exit 2; }

options=(--top "$top")
[ "$parameters" = - ] || for parameter in $parameters; do options+=(-G "$parameter"); done
[ "$blackboxes" = - ] || for box in $blackboxes; do options+=(--blackbox "$box"); done
[ "$blackboxes" = - ] || options+=(--boxes-by-parameters)
libs=$(ls "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib)
lib_options=()
for lib in $libs; do lib_options+=(--lib "$lib"); done

# inputs one folder below the working folder, which must not be a link
mkdir -p "$4"
work=$(realpath "$4")
rm -rf "$work/in"
mkdir -p "$work/in"
cd "$work"

"${GATESYN:-gatesyn}" "${options[@]}" "${lib_options[@]}" --same-polarity --stages in/stages -o in/gate.v \
  $(printf "$mutant/%s " $sources) > synth.log 2>&1
"${GATESYN:-gatesyn}" ref "${options[@]}" -o in/ref.v --findings ref_findings.txt \
  $(printf "$gold/%s " $sources) > ref.log 2>&1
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
threads: 1
report_json: report.json
log_file: eqcheck.log
JOB
status=0
"${EQCHECK:-eqcheck}" --config job.yaml > eqcheck.out 2>&1 || status=$?
case $status in
  0) echo equivalent ;;
  1) echo not equivalent ;;
  *) echo "no answer, exit $status" ;;
esac > result
exit $status
