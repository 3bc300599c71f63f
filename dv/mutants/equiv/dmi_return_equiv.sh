#!/bin/sh
set -e
cd "$(dirname "$0")/../../.."

out=build/mutants_eq
mkdir -p $out

# ROW 99, ADDRESS RAM READ ON EVERY CYCLE OUT OF RESET
python3 dv/mutants/mutate.py unit --id 99 --out $out/hdc_dmi_return_mutant.sv
sby -f -d $out/dmi_return_small dv/mutants/equiv/hdc_dmi_return_equiv.sby small
