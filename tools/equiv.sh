#!/bin/sh
# Proves a netlist equal to its RTL. The Makefile sets EQUIV_OUT, EQUIV_TOP,
# EQUIV_NETLIST, EQUIV_LIST, EQUIV_DEFINES, EQUIV_BOXES, EQUIV_LIBS and,
# where synthesis kept them, EQUIV_STAGES. EQUIV_BOX_LIST names the models of
# the black boxes, which give their ports. Only a proof passes.
set -u

mkdir -p "$EQUIV_OUT"
out=$(realpath "$EQUIV_OUT")
list=$(realpath "$EQUIV_LIST")
box_list=$(realpath "$EQUIV_BOX_LIST")
rm -rf "$out/in"
mkdir -p "$out/in"
cp "$EQUIV_NETLIST" "$out/in/net.v"

# eqcheck refuses inputs in its working folder and paths through links
hints=""
if [ -n "${EQUIV_STAGES:-}" ] && [ -d "$EQUIV_STAGES" ]; then
  cp -r "$EQUIV_STAGES" "$out/in/stages"
  hints="hints: ['in/stages']"
fi
cd "$out" || exit 1

boxes=""
for box in $EQUIV_BOXES; do
  boxes="$boxes --blackbox $box"
done
defines=""
for define in $EQUIV_DEFINES; do
  defines="$defines -D$define"
done
# shellcheck disable=SC2086
if ! gatesyn ref --top "$EQUIV_TOP" $boxes $defines --findings in/findings.txt \
  -o in/ref.v -F "$list" -F "$box_list" > ref.log 2>&1; then
  tail -5 ref.log
  exit 1
fi

libs=""
for lib in $EQUIV_LIBS; do
  libs="$libs${libs:+, }'$lib'"
done
cat > job.yaml <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$EQUIV_TOP'
verilog_design2_top: '$EQUIV_TOP'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['i_clk']
$hints
budget_wall_s: ${EQUIV_WALL:-3600}
report_json: 'report.json'
JOB

eqcheck --config job.yaml > eqcheck.log 2>&1
status=$?
grep -h "Verdict" eqcheck.log || echo "equivalence: no verdict, exit $status"
exit $status
