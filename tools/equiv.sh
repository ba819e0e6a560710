#!/usr/bin/env bash
# =============================================================================
# equiv.sh: eqcheck of one netlist against its RTL
# =============================================================================
set -euo pipefail

if (($# < 7)); then
  echo "usage: equiv.sh WORK TOP FILE_LIST NETLIST STAGES LIBERTY THREADS [NAME=VALUE ...]" >&2
  exit 2
fi
work=$1
top=$2
files=$3
netlist=$4
stages=$5
liberty=$6
threads=$7
shift 7
parameters=("$@")
wall_seconds=${EQUIV_WALL_S:-1800}

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
for input in "$files" "$netlist" "$stages" "$liberty"; do
  if [[ ! -e $input ]]; then
    echo "equiv: $input is missing" >&2
    exit 1
  fi
done

# eqcheck refuses inputs in its working folder and paths through a link, so
# the inputs are copied one folder down and the folder is entered by its
# physical path
rm -rf "$work"
mkdir -p "$work/in"
cp "$netlist" "$work/in/netlist.v"
cp -r "$stages" "$work/in/stages"

# -----------------------------------------------------------------------------
# Reference
# -----------------------------------------------------------------------------
overrides=()
for parameter in "${parameters[@]}"; do
  overrides+=(-G "$parameter")
done

if ! gatesyn ref --top "$top" "${overrides[@]}" --lib "$liberty" -o "$work/in/ref.v" \
  --findings "$work/in/findings.txt" -f "$files" > "$work/ref.log" 2>&1; then
  cat "$work/ref.log" >&2
  echo "equiv: no reference of $top written" >&2
  exit 1
fi

# -----------------------------------------------------------------------------
# Job
# -----------------------------------------------------------------------------
# Every register of the netlist may start anywhere, and each start must act as
# some start of the RTL. An x of the RTL is matched for every value it can take.
# no_guess stops the run at anything dropped or taken by default beyond the
# physical-only cells of a routed netlist.
cat > "$work/job.yaml" << EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/netlist.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: ['$liberty']
mode: replace
golden_x: free
coarse_cells: true
clock: ['i_clk']
hints: ['in/stages']
no_guess: true
threads: $threads
budget_wall_s: $wall_seconds
report_json: report.json
log_file: eqcheck.log
EOF

# -----------------------------------------------------------------------------
# Check
# -----------------------------------------------------------------------------
# Only exit 0 is a proof. 1 is a difference, 2 no answer within the budget.
status=0
(cd -P "$work" && eqcheck --config job.yaml > eqcheck.out 2>&1) || status=$?
verdict=$(grep -o 'Verdict: .*' "$work/eqcheck.out" | tail -n 1 || true)
echo "${verdict:-no verdict line, exit $status}"
if ((status != 0)); then
  tail -n 20 "$work/eqcheck.out" >&2
  echo "equiv: $netlist is not proved equal to $top (exit $status), log in $work" >&2
  exit 1
fi
