#!/usr/bin/env bash
# ============================================================================
# golden_check.sh : regenerate golden images and compare
# ============================================================================
set -eu
work=$1
cocotbext_pcie=0.2.16
mkdir -p "$work"

if [ ! -x "$work/venv/bin/python" ]; then
  /usr/bin/python3 -m venv "$work/venv"
fi
if ! "$work/venv/bin/python" -c "import cocotbext.pcie" 2>/dev/null; then
  "$work/venv/bin/pip" install -q "cocotbext-pcie==$cocotbext_pcie"
fi

rm -rf "$work/out"
"$work/venv/bin/python" dv/scripts/gen_golden.py --out "$work/out"
if ! diff -r dv/tests/cases/golden "$work/out"; then
  echo "golden: committed images differ from cocotbext-pcie $cocotbext_pcie output"
  exit 1
fi
echo "golden: $(ls "$work/out" | wc -l) images match cocotbext-pcie $cocotbext_pcie"
