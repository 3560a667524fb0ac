#!/bin/bash
# Model-checks one Murphi model: run.sh MODEL BUILD_DIR
set -euo pipefail
model=$1
out=$2
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"
rumur --deadlock-detection off "$here/$model.m" --output "$out/$model.c"
gcc -O2 -mcx16 -std=c11 "$out/$model.c" -o "$out/$model" -lpthread
start=$(date +%s)
"$out/$model" > "$out/$model.log" 2>&1 || true
echo "$model: $(( $(date +%s) - start )) s"
grep -A2 "State Space Explored" "$out/$model.log" | grep states
grep -q "No error found" "$out/$model.log"
