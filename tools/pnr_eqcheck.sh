#!/bin/bash
# equivalence in two proofs: the synthesized netlist against the RTL
# reference, with the stage hints, then the routed netlist against the
# synthesized one; word: pnr folder
set -euo pipefail
folder=$(realpath "$1")
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
work=$folder/eqcheck
rm -rf "$work"
mkdir -p "$work/in"

# inputs one folder below the working folder, which must not be a link
cp "$folder/synth/ref.v" "$folder/synth/ref.v.boxes" "$work/in/"
cp -r "$folder/synth/stages" "$work/in/stages"
cp "$folder/synth/mth_top.v" "$work/in/synth.v"
cp "$folder"/layout/results/asap7/*/base/6_final.v "$work/in/routed.v"

libs=$(ls "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib)
for macro in $(grep -o '\bfake[a-z0-9_]*' "$work/in/synth.v" | sort -u); do
  libs="$libs $lib_dir/$macro.lib"
done

# job name, golden, candidate, further keys
write_job() {
  cat > "$work/$1.yaml" <<JOB
input_paths:
  - ['in/$2', 'in/ref.v.boxes']
  - ['in/$3', 'in/ref.v.boxes']
verilog_design1_top: 'mth_top'
verilog_design2_top: 'mth_top'
liberty_files: [$(printf "'%s', " $libs | sed 's/, $//')]
mode: replace
golden_x: free
clock: ['i_clk']
ignored_cells: ['TAPCELL*', 'FILLER*', 'DECAP*']
budget_wall_s: 1800
threads: 4
report_json: $1.json
log_file: $1.log
$4
JOB
}
write_job synthesized ref.v synth.v "coarse_cells: true
hints: ['in/stages']"
write_job routed synth.v routed.v ""

cd "$work"
"${EQCHECK:-eqcheck}" --config synthesized.yaml > synthesized.out 2>&1
"${EQCHECK:-eqcheck}" --config routed.yaml > routed.out 2>&1
