#!/usr/bin/env bash
# ============================================================================
# equiv_release.sh : release netlist of one unit against the present RTL
# ============================================================================
# Words: reference folder of the present RTL, synthesis folder of the
# release, top module, run folder
set -euo pipefail
ref_dir=$(realpath "$1")
synth_dir=$(realpath "$2")
top=$3
run_dir=$4
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
macro_list=$(realpath syn/macros.txt)

# Inputs one folder below the run folder, none of them linked
rm -rf "$run_dir"
mkdir -p "$run_dir/in/lib"
run_dir=$(realpath "$run_dir")
cp "$ref_dir/$top.ref.v" "$ref_dir/$top.ref.v.boxes" "$run_dir/in/"
cp -r "$synth_dir/stages" "$run_dir/in/stages"
cp "$synth_dir/$top.v" "$run_dir/in/$top.release.v"

# Slow-corner cells and the macros
libs=()
for group in AO INVBUF OA SIMPLE SEQ; do
    for file in "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*; do
        name=$(basename "${file%.gz}")
        if [[ $file == *.gz ]]; then
            gunzip -c "$file" > "$run_dir/in/lib/$name"
        else
            cp "$file" "$run_dir/in/lib/$name"
        fi
        libs+=("'in/lib/$name'")
    done
done
while read -r macro; do
    [[ -z $macro || $macro == \#* ]] && continue
    cp "$lib_dir/$macro.lib" "$run_dir/in/lib/"
    libs+=("'in/lib/$macro.lib'")
done < "$macro_list"
lib_words=$(IFS=,; echo "${libs[*]}")

# Job
# The same claim as for a routed netlist: the release netlist acts as the
# present RTL from a reset of two cycles. The stages of the release
# synthesis guide the search, and nothing in them is believed.
cat > "$run_dir/job.yaml" <<JOB
input_paths:
  - ['in/$top.ref.v', 'in/$top.ref.v.boxes']
  - ['in/$top.release.v', 'in/$top.ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_words]
mode: replace
reset: {rst_n: 0}
reset_cycles: 2
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: ${NUM_CORES:-4}
budget_wall_s: 2400
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

cd "$run_dir"
status=0
eqcheck --config job.yaml || status=$?

# Result as a word
case $status in
    0) echo equal > result.txt ;;
    1) echo different > result.txt ;;
    2) echo undecided > result.txt ;;
    *) echo "not run, exit $status" > result.txt ;;
esac
exit $status
