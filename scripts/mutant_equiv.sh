#!/usr/bin/env bash
# Prove a surviving deliberate fault equivalent to the original module
set -euo pipefail
id=$1
root=$(cd "$(dirname "$0")/.." && pwd)
row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants.tsv")
[ -n "$row" ] || { echo "mutant_equiv: no row $id"; exit 2; }
file=$(echo "$row" | cut -f3)
line=$(echo "$row" | cut -f4)
old=$(echo "$row" | cut -f6)
new=$(echo "$row" | cut -f7)
work="$root/build/mutants/equiv_$id"
rm -rf "$work" && mkdir -p "$work"

# Build the original and the faulty copy under another module name
module=$(grep -m1 -oE '^module +[a-z_0-9]+' "$root/$file" | awk '{print $2}')
cp "$root/$file" "$work/gold.sv"
OLD="$old" NEW="$new" LINE="$line" python3 - "$work/gold.sv" "$work/gate.sv" "$module" <<'PY'
import os, sys
lines = open(sys.argv[1]).readlines()
index = int(os.environ["LINE"]) - 1
assert lines[index].strip() == os.environ["OLD"], "line no longer matches the table"
lines[index] = lines[index].replace(os.environ["OLD"], os.environ["NEW"])
text = "".join(lines).replace(f"module {sys.argv[3]}", "module gate_copy", 1)
open(sys.argv[2], "w").write(text)
PY

# Prove every output and register equal
cat > "$work/equiv.ys" <<EOS
read_slang -I$root/rtl $root/rtl/bzt_pkg.sv $root/rtl/bzt_fp_pkg.sv $work/gold.sv $work/gate.sv --top $module --top gate_copy
proc
opt_clean
async2sync
equiv_make $module gate_copy equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert
EOS
echo "mutant_equiv: $id in $file:$line"
yosys -q -l "$work/equiv.log" "$work/equiv.ys" >/dev/null
grep -E "proven|unproven" "$work/equiv.log" | tail -2
echo "mutant_equiv: $id proved equivalent"
