#!/bin/bash
# proves a mutant row equivalent to the unmutated RTL, in a work folder outside the tree
set -euo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
id=${1:-m06}
out=${2:-$root/build/mutants/$id/eqy}

rm -rf "$out"
mkdir -p "$out"
cp "$root/dv/mutants/eqy/$id.eqy" "$root/rtl/spt_pkg.sv" "$root/rtl/spt_tse_pkg.sv" "$out/"
python3 - "$root" "$id" "$out" <<'PY'
import shutil
import sys
from pathlib import Path

root, ident, out = Path(sys.argv[1]), sys.argv[2], Path(sys.argv[3])
sys.path.insert(0, str(root / "dv/mutants"))
import run

_, rows = run.read_table(root / "dv/mutants/mutants.tsv")
row = next(row for row in rows if row["id"] == ident)
copy = out / "copy"
(copy / "rtl").mkdir(parents=True)
source = Path(row["file"])
shutil.copy(root / source, copy / source)
if not run.apply(copy, row):
    sys.exit(f"{ident}: line not found in {source}")
shutil.copy(root / source, out / source.name)
shutil.copy(copy / source, out / (source.stem + "_gate.sv"))
print(f"{ident}: {source}:{row['line']} mutated")
PY

cd "$out"
eqy -f "$id.eqy" -d work
