#!/bin/sh
# Power-up value of the LRST sequence flops for the gate-level run
#
# The flops have no reset and no load before the first LRST, so a run from x
# never gives them a value. Their D pins are forced for the first clock edges,
# with bits drawn on SEED, and then released.
set -e
netlist=$1
seed=$2
output=$3

names=$(grep -o '\\[^ ]*u_link\.reset_seq_q\[[0-9]*\][^ ]*' "$netlist" | sort -u)
if [ -z "$names" ]; then
  echo "gls: no LRST sequence flops found in $netlist" >&2
  exit 1
fi

echo "$names" | awk -v seed="$seed" '
  BEGIN { srand(seed); print "// Written by tools/gls_sequence_power_up.sh from the netlist"; print "module bth_gls_sequence_power_up;"; print "  initial begin" }
  { names[NR] = $0; printf "    force bth_gls_tb.dut.%s .D = 1'\''b%d;\n", $0, int(rand() * 2) }
  END {
    print "    repeat (4) @(posedge bth_gls_tb.clk);"
    print "    #1;"
    for (i = 1; i <= NR; i++) printf "    release bth_gls_tb.dut.%s .D;\n", names[i]
    print "  end"
    print "endmodule"
  }' > "$output"
echo "gls: power-up value given to $(echo "$names" | wc -l) LRST sequence flops"
