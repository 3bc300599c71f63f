#!/bin/sh
set -e
cd "$(dirname "$0")/../../.."

out=build/mutants_eq
mkdir -p $out

# ROW 33, DATA-STAGE PARK RECORD FLAGGED AS HOLDING A RESPONSE SLOT
python3 dv/mutants/mutate.py unit --id 33 --out $out/hdc_bank_data_path_mutant.sv
sby -f -d $out/park_data dv/mutants/equiv/hdc_park_data_equiv.sby
