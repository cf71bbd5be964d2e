#!/bin/bash
# Equivalence by unit

set -u

# Take the settings from the make include
netlist=${EQ_NETLIST:?}
folder=${EQ_DIR:?}
top=${EQ_TOP:?}
units=${EQ_UNITS:?}
libs=${EQ_LIBS:?}
macros=${EQ_MACROS:-}
sources=${EQ_SOURCES:?}
top_params=${EQ_PARAMS:-}
wall=${EQ_WALL:-3600}
threads=${EQ_THREADS:-2}
rss=${EQ_RSS_GB:-8}
only=${EQ_ONLY:-}
gatesyn=${GATESYN:-gatesyn}
eqcheck=${EQCHECK:-eqcheck}

fail() {
  echo "pnr-equiv: $*"
  exit 1
}

[ -f "$netlist" ] || fail "missing netlist $netlist"
command -v "$gatesyn" > /dev/null || fail "missing $gatesyn"
command -v "$eqcheck" > /dev/null || fail "missing $eqcheck"
mkdir -p "$folder" || fail "cannot make $folder"
folder=$(cd "$folder" && pwd -P)
summary=$folder/summary.txt
: > "$summary"

# Tell whether a job is to run
selected() {
  [ -z "$only" ] || [[ " $only " == *" $1 "* ]]
}

# Print one module of a netlist
extract_module() {
  awk -v name="$1" '
    $1 == "module" { split($2, word, "("); inside = (word[1] == name) }
    inside { print }
    inside && $1 == "endmodule" { inside = 0 }' "$2"
}

# Print the instance and module of each instance line of a module text
instance_modules() {
  awk '$1 != "module" && $1 ~ /^[A-Za-z_][A-Za-z0-9_$]*$/ && $0 ~ /\(/ {
    name = $2
    sub(/\(.*/, "", name)
    if (name != "" && name !~ /^[.(]/) print name, $1
  }'
}

# Write a reference with gatesyn ref
write_reference() {
  local job=$1 module=$2
  shift 2
  local words=(--top "$module" --findings "$job/in/ref.found" -o "$job/in/ref.v")
  local item
  for item in $libs; do words+=(--lib "$item"); done
  for item in $macros; do words+=(--blackbox "$item"); done
  $gatesyn ref "${words[@]}" "$@" $sources > "$job/ref.log" 2>&1 || {
    tail -20 "$job/ref.log"
    return 1
  }
}

# Write the job file of one check
write_job() {
  local job=$1 golden_top=$2 candidate_top=$3 boxes=$4
  local golden="'in/ref.v'" candidate="'in/net.v'"
  if [ -n "$boxes" ]; then
    golden="$golden, 'in/ref.v.boxes'"
    candidate="$candidate, 'in/ref.v.boxes'"
  fi
  {
    echo "input_paths:"
    echo "  - [$golden]"
    echo "  - [$candidate]"
    echo "verilog_design1_top: '$golden_top'"
    echo "verilog_design2_top: '$candidate_top'"
    echo "liberty_files: [$(echo $libs | sed 's/ /, /g')]"
    echo "mode: replace"
    echo "golden_x: dont_care"
    echo "coarse_cells: true"
    echo "clock: ['aclk']"
    echo "reset: {aresetn: 0}"
    echo "reset_cycles: 2"
    echo "threads: $threads"
    echo "budget_rss_gb: $rss"
    echo "budget_wall_s: $wall"
    echo "report_json: report.json"
    echo "log_file: eqcheck.log"
  } > "$job/job.yaml"
}

# Run one job and note its exit, time and memory
run_job() {
  local name=$1 job=$2 status=0 seconds memory
  local start=$(date +%s)
  (cd "$job" && $eqcheck --config job.yaml > run.log 2>&1) || status=$?
  seconds=$(($(date +%s) - start))
  memory=$(grep -o '"peak_rss_mb":[0-9]*' "$job/report.json" 2>/dev/null | cut -d: -f2)
  printf '%-10s exit %d, %5d s, peak %s MB\n' "$name" "$status" "$seconds" "${memory:-unknown}" \
    | tee -a "$summary" | sed 's/^/pnr-equiv: /'
  if [ $status -ne 0 ]; then
    tail -3 "$job/run.log"
  fi
  return $status
}

failed=0
missing=0
modules=$(extract_module "$top" "$netlist" | instance_modules)
[ -n "$modules" ] || fail "no instances in $top of $netlist"

# Prove each unit against its own text
for spec in $units; do
  IFS=: read -r instance module params <<< "$spec"
  selected "$instance" || continue
  job=$folder/$instance
  rm -rf "$job" && mkdir -p "$job/in"
  candidate=$(awk -v name="$instance" '$1 == name { print $2 }' <<< "$modules")
  if [ -z "$candidate" ]; then
    echo "pnr-equiv: $instance is not a module of its own in $netlist"
    printf '%-10s not found\n' "$instance" >> "$summary"
    missing=1
    continue
  fi
  echo "pnr-equiv: $instance ($module${params:+ $params}) against $candidate"
  settings=()
  for setting in ${params//,/ }; do settings+=(-G "$setting"); done
  if ! write_reference "$job" "$module" "${settings[@]}"; then
    printf '%-10s no reference\n' "$instance" >> "$summary"
    failed=1
    continue
  fi
  extract_module "$candidate" "$netlist" > "$job/in/net.v"
  write_job "$job" "$module" "$candidate" ""
  run_job "$instance" "$job" || failed=1
done

# Prove the top with the units as boxes
if ! selected top; then
  [ $failed -eq 0 ] && [ $missing -eq 0 ] || fail "FAIL, see $summary (exit 1 not equal, 2 no answer, 3 to 5 refused or not run)"
  echo "pnr-equiv: PASS, $only proved equal to the RTL, other jobs not run"
  exit 0
fi
if [ $missing -ne 0 ]; then
  printf '%-10s not run, units missing\n' top >> "$summary"
  fail "FAIL, units missing, see $summary (synthesis and layout have to keep them as modules)"
fi
job=$folder/top
rm -rf "$job" && mkdir -p "$job/in"
echo "pnr-equiv: $top with the units as boxes"
settings=()
for spec in $units; do settings+=(--blackbox "$(cut -d: -f2 <<< "$spec")"); done
for setting in $top_params; do settings+=(-G "$setting"); done

# Give each unit of the netlist the box name of the reference
if write_reference "$job" "$top" "${settings[@]}"; then
  extract_module "$top" "$netlist" | awk '
    NR == FNR { box[$1] = $2; next }
    $1 != "module" && $0 ~ /\(/ {
      name = $2
      sub(/\(.*/, "", name)
      if (name in box) sub(/[^ ]+/, box[name])
    }
    { print }' <(instance_modules < "$job/in/ref.v") - > "$job/in/net.v"
  write_job "$job" "$top" "$top" boxes
  run_job top "$job" || failed=1
else
  printf '%-10s no reference\n' top >> "$summary"
  failed=1
fi

if [ $failed -ne 0 ]; then
  fail "FAIL, see $summary (exit 1 not equal, 2 no answer, 3 to 5 refused or not run)"
fi
if [ -n "$only" ]; then
  echo "pnr-equiv: PASS, $only proved equal to the RTL, other jobs not run"
else
  echo "pnr-equiv: PASS, every unit and the top proved equal to the RTL"
fi
