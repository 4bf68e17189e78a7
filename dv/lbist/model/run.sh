#!/usr/bin/env bash
set -euo pipefail

if [[ $# -lt 1 || $# -gt 2 || ( $# -eq 2 && $2 != update ) ]]; then
  echo "usage: dv/lbist/model/run.sh BUILD_DIR [update]" >&2
  exit 2
fi
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)
model=dv/lbist/model
cases=dv/tests/cases
cc=${CC:-cc}
flags=(-std=c99 -O2 -Wall -Wextra -pedantic -Werror -I"$root/$model")
cd "$root"

# BUILD
"$cc" "${flags[@]}" $model/hlsc_lbist_ref.c $model/selftest.c -o "$build/selftest"
"$cc" "${flags[@]}" $model/hlsc_lbist_ref.c $model/hlsc_lbist_ref_main.c -o "$build/hlsc_lbist_ref_main"

# REGENERATION
if [[ $# -eq 2 ]]; then
  python3 dv/lbist/gen/gen_cut.py
  "$build/hlsc_lbist_ref_main" --svh $cases/hlsc_lbist_keyon.svh $cases/hlsc_lbist_cut_64x128.tbl
fi

# CHECKS
python3 dv/lbist/gen/gen_cut.py --check
"$build/hlsc_lbist_ref_main" --svh $cases/hlsc_lbist_keyon.svh --check $cases/hlsc_lbist_cut_64x128.tbl
"$build/selftest" $cases/hlsc_lbist_cut_64x128.tbl $cases/hlsc_lbist_cut_8x6.tbl "$build/escape.tbl"
