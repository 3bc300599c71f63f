#!/bin/sh
set -e
cd "$(dirname "$0")/../../.."

out=build/mutants_eq
mkdir -p $out

# ROW 33, DATA-STAGE PARK RECORD FLAGGED AS HOLDING A RESPONSE SLOT
# MUTANT_SOURCE names another faulty copy of the data stages, to show that the proof can fail.
if [ -n "$MUTANT_SOURCE" ]; then
  sed -e 's/^module hdc_bank_data_path$/module hdc_bank_data_path_mutant/' "$MUTANT_SOURCE" \
    > $out/hdc_bank_data_path_mutant.sv
else
  python3 dv/mutants/mutate.py unit --id 33 --out $out/hdc_bank_data_path_mutant.sv
fi

# The prover's reader has no $onehot, so the wait buffer is read through a one-count copy
sed -E 's/\$onehot\(([^()]+)\)/($countones(\1) == 1)/g' rtl/bank/hdc_wait_buf.sv > $out/hdc_wait_buf.sv
! grep -n '\$onehot(' $out/hdc_wait_buf.sv
sby -f -d $out/park_data dv/mutants/equiv/hdc_park_data_equiv.sby
