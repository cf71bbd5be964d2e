#!/bin/bash
# Deliberate faults in copies of a netlist

set -eu

# Take the synthesized netlist of the reduced top and a folder for the copies
netlist=${1:?netlist}
folder=${2:?folder}
mkdir -p "$folder"

# Cut bit 0 of hash_salt0 between u_ctl and u_hash, leaving the pin on a net
# that nothing drives
echo "plant: salt_cut, hash_salt0[0] of u_hash on an undriven net"
awk '
/^module ard_top\(/ { top = 1 }
top && /^  wire / && !declared { print "  wire planted_cut;"; declared = 1 }
/^  ard_hash u_hash / { hash = 1 }
hash && /^ +\.hash_salt0\(\{/ { cut = sub(/ [^ ,]+ \}\)/, " planted_cut })"); hash = 0 }
{ print }
END { exit !(declared && cut) }
' "$netlist" > "$folder/salt_cut.v"

# Leave the write enable of the first RAM macro open
echo "plant: macro_open, we_in of the first fakeram7 macro open"
awk '
/^  fakeram7_/ && !done { macro = 1 }
macro && /^ +\.we_in\(/ { sub(/\.we_in\([^)]*\)/, ".we_in()"); macro = 0; done = 1 }
{ print }
END { exit !done }
' "$netlist" > "$folder/macro_open.v"

# Leave open lbl_valid of u_rfc, an input that ard_rfc does not read
echo "plant: unit_open, lbl_valid of u_rfc open"
awk '
/^  ard_rfc u_rfc / { rfc = 1 }
rfc && /^ +\.lbl_valid\(/ { sub(/\.lbl_valid\([^)]*\)/, ".lbl_valid()"); rfc = 0; done = 1 }
{ print }
END { exit !done }
' "$netlist" > "$folder/unit_open.v"

# Show each change against the netlist
for name in salt_cut macro_open unit_open; do
  echo "plant: $name differs in $(diff "$netlist" "$folder/$name.v" | grep -c '^>') lines"
done
