#!/bin/bash
# Routed figures of a block at WC and BC, one laypnr run per corner:
# pnr_report.sh REPORT_TCL OUT, with PNR_RESULTS, PNR_WC_LIBS and PNR_BC_LIBS set.
# Each corner's own run lets align_virtual_clocks -follow, kept in the .odb,
# give the port clock that corner's latency alone.
set -e
report=$1
out=$2
for corner in WC BC; do
  PNR_CORNERS=$corner PNR_OUT=$out.$corner PNR_PATHS=$out laypnr -exit "$report"
done
sort -u "$out.WC" "$out.BC" > "$out"
