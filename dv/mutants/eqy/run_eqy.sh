#!/usr/bin/env bash
# Equivalence proof of one mutant: dv/mutants/eqy/run_eqy.sh <id>
# Gold is rtl/ as it is, gate is rtl/ with the table row applied; the
# proof passes only if eqy reports every partition equivalent. EQY_JOBS sets
# the partitions proved at once (3 by default).
set -euo pipefail
cd "$(dirname "$0")/../../.."
id=$1
config=$PWD/dv/mutants/eqy/$id.eqy
work=$PWD/build/mutants/eqy/$id
[[ -f $config ]] || { echo "no config $config"; exit 1; }

# Gold and gate trees
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
cp -r rtl "$work/gold/"
cp -r rtl "$work/gate/"
python3 - "$id" "$work/gate" <<'PY'
import pathlib, sys
ident, gate = sys.argv[1], pathlib.Path(sys.argv[2])
rows = []
for table in ("table.tsv", "reported.tsv"):
    lines = [l for l in pathlib.Path("dv/mutants", table).read_text().splitlines() if l.strip()]
    header = lines[0].split("\t")
    rows += [dict(zip(header, l.split("\t"))) for l in lines[1:]]
row = next(r for r in rows if r["id"] == ident)
source = gate / row["file"]
text = source.read_text().splitlines(keepends=True)
hits = [i for i, t in enumerate(text) if t.strip() == row["old"]]
index = int(row["line"]) - 1
if text[index].strip() != row["old"]:
    if len(hits) != 1:
        sys.exit(f"{ident}: line gone")
    index = hits[0]
indent = text[index][: len(text[index]) - len(text[index].lstrip())]
text[index] = indent + row["new"] + "\n"
source.write_text("".join(text))
print(f"{ident}: {row['file']}:{index + 1} mutated")
PY
diff -r "$work/gold/rtl" "$work/gate/rtl" || true

# Proof
cd "$work"
if timeout 3000 eqy -f -j "${EQY_JOBS:-3}" -d run "$config" >eqy.log 2>&1 && grep -q "Successfully proved designs equivalent" eqy.log; then
  echo "PASS $id equivalent (see ${work#$OLDPWD/}/eqy.log)"
else
  tail -20 eqy.log
  echo "FAIL $id not proved (see ${work#$OLDPWD/}/eqy.log)"
  exit 1
fi
