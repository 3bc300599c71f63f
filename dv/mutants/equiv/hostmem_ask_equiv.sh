#!/bin/sh
set -e
cd "$(dirname "$0")/../../.."

out=build/mutants_eq
mkdir -p $out

# ROW 102, TRACKER STEP DECODE ONE PASS PAST ITS END
# MUTANT_SOURCE names another faulty copy of the engine, to show that the proof can fail.
if [ -n "$MUTANT_SOURCE" ]; then
  sed -e 's/^module hdc_hostmem$/module hdc_hostmem_mutant/' "$MUTANT_SOURCE" > $out/hdc_hostmem_mutant.sv
else
  python3 dv/mutants/mutate.py unit --id 102 --out $out/hdc_hostmem_mutant.sv
fi
for build in ${BUILDS:-small large}; do
  sby -f -d $out/hostmem_ask_$build dv/mutants/equiv/hdc_hostmem_ask_equiv.sby $build
done
