#!/usr/bin/env bash
# Equivalence of a netlist against the reference of synth.tcl -stages: NETLIST SYNTH_DIR RUN_DIR
# EQUIV_TOP names the design top (kor_d2d_adapter by default).
set -euo pipefail

netlist=$(realpath "$1")
synth_dir=$(realpath "$2")
run_dir=$3
eqcheck=${EQCHECK:-eqcheck}
budget=${EQUIV_BUDGET_S:-3000}
threads=${EQUIV_THREADS:-2}
top=${EQUIV_TOP:-kor_d2d_adapter}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

for input in "$netlist" "$synth_dir/reference.v" "$synth_dir/reference.v.boxes" "$synth_dir/stages"; do
  if [ ! -e "$input" ]; then
    echo "equiv: missing $input" >&2
    exit 4
  fi
done

# Inputs one folder below the run folder
# eqcheck refuses inputs in its working folder and paths through symbolic links, so the run
# folder is made anew and the inputs are copied into it.
rm -rf "$run_dir"
mkdir -p "$run_dir/in"
run_dir=$(realpath "$run_dir")
cp "$netlist" "$run_dir/in/net.v"
cp "$synth_dir/reference.v" "$run_dir/in/ref.v"
cp "$synth_dir/reference.v.boxes" "$run_dir/in/ref.v.boxes"
cp -r "$synth_dir/stages" "$run_dir/in/stages"

libs=""
for lib in asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz fakeram7_64x256.lib fakeram7_128x64.lib \
  fakeram7_256x256.lib fakeregfile_32x46.lib fakeregfile_64x64.lib fakeregfile_128x64.lib; do
  libs="$libs${libs:+, }'$lib_dir/$lib'"
done

cat > "$run_dir/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck.log'
threads: $threads
budget_wall_s: $budget
EOF

cd "$run_dir"
start=$(date +%s)
status=0
"$eqcheck" --config job.yaml > eqcheck.out 2>&1 || status=$?
seconds=$(( $(date +%s) - start ))
tail -n 20 eqcheck.out
echo "equiv: $netlist exit $status after $seconds s" | tee result.txt
exit "$status"
