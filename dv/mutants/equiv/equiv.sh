#!/usr/bin/env bash
# Proves a surviving planted bug equivalent to the unmodified RTL.
# Usage: equiv.sh ID   (M05 or M23)
set -euo pipefail
cd "$(dirname "$0")/../../.."
root=$PWD
id=$1
work=$root/${BUILD_DIR:-build}/mutants-equiv/$id
here=$root/dv/mutants/equiv

case "$id" in
  M05) module=dor_core; miter=fv_miter_core ;;
  M23) module=dor_data_router; miter= ;;
  *) echo "no equivalence setup for $id"; exit 1 ;;
esac

# Unmodified and mutated copies of the RTL
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
cp -r rtl "$work/gold/"
cp -r rtl "$work/gate/"
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
[ -n "$row" ] || { echo "$id is not in the table"; exit 1; }
python3 - "$work/gate" "$row" "$module" "${miter:+rename}" <<'PY'
import re
import sys
copy, row, module, rename = sys.argv[1:5]
_, _, path, _, old, new, _ = row.split('\t')
text = open(f'{copy}/{path}').read().split('\n')
hits = [i for i, line in enumerate(text) if line == old]
if not hits:
    sys.exit(f'line not found in {path}')
text[hits[0]] = new
open(f'{copy}/{path}', 'w').write('\n'.join(text))
if rename:
    # The miter holds both versions, so the mutated module gets its own name, and so does the
    # proved module above it when the bug sits in one of its stages (same folder)
    folder = f'{copy}/{path.rsplit("/", 1)[0]}'
    sub = re.search(r'^module\s+(\w+)', open(f'{copy}/{path}').read(), re.M).group(1)
    names = [module] if sub == module else [module, sub]
    for name in names:
        source = f'{folder}/{name}.sv'
        text = open(source).read()
        for other in names:
            text = re.sub(rf'^(module\s+){other}\b', rf'\g<1>{other}_mutant', text, flags=re.M)
            text = re.sub(rf'^(\s+){other}(\s+#\(|\s+u_)', rf'\g<1>{other}_mutant\2', text, flags=re.M)
        open(source, 'w').write(text)
PY
for side in gold gate; do
  grep -v 'dor_dcls_top\|dor_sram_model' rtl/dor_large.f |
    sed -e "s#^-I#-I$work/$side/#" -e "s#^rtl/#$work/$side/rtl/#" > "$work/$side.f"
done
cd "$work"

# Without a miter: the two versions match register for register
if [ -z "$miter" ]; then
  cat > equiv.eqy <<EQY
[gold]
read_slang -D SYNTHESIS -f $work/gold.f --top $module
prep -top $module

[gate]
read_slang -D SYNTHESIS -f $work/gate.f --top $module
prep -top $module

[strategy simple]
use sat
depth 5

[strategy deep]
use sby
depth 2
engine smtbmc bitwuzla
EQY
  eqy -f equiv.eqy > equiv.log 2>&1 || { tail -n 20 equiv.log; echo "$id: NOT PROVEN"; exit 1; }
  echo "$id: equivalent (eqy, log $work/equiv.log)"
  exit 0
fi

# Miter: reset both copies, then every output must agree in every later cycle. Flops
# without a reset start at zero in both copies.
cp "$work/gold.f" miter.f
grep "/$module.sv\$" "$work/gate.f" >> miter.f
mutated=$(awk -F'\t' -v id="$id" '$1 == id { print $3 }' "$root/dv/mutants/mutants.tsv")
if [ "$(basename "$mutated")" != "$module.sv" ]; then
  echo "$work/gate/$mutated" >> miter.f
fi
echo "$here/$miter.sv" >> miter.f
cat > miter.ys <<YS
read_slang -D SYNTHESIS -D FORMAL -f miter.f --top $miter
prep -top $miter
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w
chformal -remove -assume
setundef -init -zero
flatten
memory_map -formal
opt -fast
formalff -clk2ff
dffunmap
setundef -undriven -anyseq
techmap
opt -fast
aigmap
opt_clean
write_aiger -B -zinit miter.aig
YS
yosys -q -l miter_yosys.log miter.ys > /dev/null 2>&1 || { tail -n 20 miter_yosys.log; echo "$id: miter did not build"; exit 1; }
yosys-abc -c "read_aiger miter.aig; fold; dprove -v" > equiv.log 2>&1 || true
if grep -q 'Networks are equivalent' equiv.log; then
  echo "$id: equivalent (miter, log $work/equiv.log)"
else
  tail -n 5 equiv.log
  echo "$id: NOT PROVEN"
  exit 1
fi
