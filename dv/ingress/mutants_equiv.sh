#!/bin/sh
set -e
cd "$(dirname "$0")/../.."

out=build/mutants_eq
mkdir -p $out

# MUTANT 19, SPLIT FLAGS SET BY RESET
sed -e 's/^module hdc_ingress_b$/module hdc_ingress_b_mutant/' \
    -e "0,/split_q\[entry\] <= 1'b0;/s//split_q[entry] <= 1'b1;/" \
    rtl/ingress/hdc_ingress_b.sv > $out/hdc_ingress_b_mutant.sv
test "$(diff rtl/ingress/hdc_ingress_b.sv $out/hdc_ingress_b_mutant.sv | grep -c '^>')" -eq 2
sby -f -d $out/ingress_b_split dv/ingress/hdc_ingress_b_equiv.sby

# MUTANTS 18 AND 22, WRITE DATA NEVER WAITS
for build in large small; do
  sby -f -d $out/wdata_path_$build dv/ingress/hdc_wdata_path_formal.sby $build
done
