#!/bin/bash
# Netlist connection check

set -u

# Take the netlist as the argument and the settings from the make include
netlist=${1:?netlist}
folder=${CHECK_DIR:?}
top=${CHECK_TOP:?}
libs=${CHECK_LIBS:?}
macros=${CHECK_MACROS:-}
macro_models=${CHECK_MACRO_MODELS:-}
macro_libs=${CHECK_MACRO_LIBS:-}
gatesyn=${GATESYN:-gatesyn}

fail() {
  echo "netlist-check: $*"
  exit 1
}

[ -f "$netlist" ] || fail "missing netlist $netlist"
command -v "$gatesyn" > /dev/null || fail "missing $gatesyn"
[ -z "$macros" ] || [ -n "$macro_libs" ] || fail "no libraries for the macros $macros"
mkdir -p "$folder" || fail "cannot make $folder"

# Write a simulation model of every library cell, so that each cell reads
# its inputs and an open one is found
words=()
for item in $libs; do words+=(--lib "$item"); done
$gatesyn models "${words[@]}" -o "$folder/cells.v" > "$folder/models.log" 2>&1 || {
  tail -20 "$folder/models.log"
  fail "FAIL, no cell models"
}

# Take the macros as black boxes, declared by their models
boxes=()
for item in $macro_models; do boxes+=(--ours "$item"); done
for item in $macros; do boxes+=(--blackbox "$item"); done

# Run one check and show its findings. SV-291 stays a warning, because the
# search for races at the clock runs out of work on the clock tree of a
# routed netlist, and under --no-guess it then ends the run with no verdict
# on drivers and loops. Races at the clock of a routed netlist go unchecked.
check() {
  local name=$1 status=0
  shift
  $gatesyn --no-guess --allow SV-291 lint --top "$top" --rules chip --ours "$folder/cells.v" "${boxes[@]}" "$@" \
    "$netlist" > "$folder/$name.log" 2>&1 || status=$?
  grep -E '^(Warning|ERROR)' "$folder/$name.log" | grep -v 'BASE-008' | head -20 | sed 's/^/    /'
  echo "netlist-check: $name, exit $status"
  return $status
}

# Check the whole netlist: a net with no driver, an open cell input, a pin
# of another width than its port, several drivers or a loop
failed=0
echo "netlist-check: $netlist"
check whole || failed=1

# Check the top again with every module of the netlist as a black box,
# because a net with no driver that reaches only an input that its unit does
# not read is not a fault inside the unit
units=$(awk -v top="$top" '$1 == "module" { split($2, word, "("); if (word[1] != top) print word[1] }' "$netlist")
if [ -n "$units" ]; then
  unit_boxes=()
  for item in $units; do unit_boxes+=(--blackbox "$item"); done
  check units_as_boxes "${unit_boxes[@]}" || failed=1
fi

# Look for inputs with no net at all, which lint passes wherever nothing
# reads them: a pin of a macro box, or a unit input that the unit leaves
status=0
$gatesyn --no-guess "$(dirname "$0")/pnr_open_pins.tcl" top="$top" netlist="$netlist" \
  libs="$libs $macro_libs" > "$folder/open_pins.log" 2>&1 || status=$?
grep -E '^(Warning|ERROR|open_pins)' "$folder/open_pins.log" | grep -v 'BASE-008' | head -22 | sed 's/^/    /'
echo "netlist-check: open_pins, exit $status"
if [ $status -ne 0 ] || ! grep -q '^open_pins: 0 of [1-9]' "$folder/open_pins.log"; then
  failed=1
fi

[ $failed -eq 0 ] || fail "FAIL, see $folder"
echo "netlist-check: PASS, every net driven, every input connected, every pin as wide as its port"
