#!/bin/sh
set -e
cd "$(dirname "$0")/../../.."

out=build/mutants_eq
mkdir -p $out

# ROW 39, PICK LOOP ONE PASS PAST ITS END
python3 dv/mutants/mutate.py unit --id 39 --out $out/hdc_snoop_data_mutant.sv
for build in large small; do
  sby -f -d $out/snoop_data_$build dv/mutants/equiv/hdc_snoop_data_equiv.sby $build
done
