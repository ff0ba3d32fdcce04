#!/usr/bin/env bash
# =============================================================================
# run.sh : equivalence proofs of waived mutants
# =============================================================================
# For each ID given, the row's fault is put into a copy of its file beside the
# .eqy script, and eqy proves the copy equal to the shipped RTL. A mutant that
# is equivalent only under the order its parent unit keeps has a .sby miter
# instead, which holds both copies, so the copy's module takes the ID as a
# suffix.
set -euo pipefail
cd "$(dirname "$0")"

for id in "$@"; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' ../../dv/mutants.tsv)
  [[ -n "$row" ]] || { echo "mutant $id: no row in dv/mutants.tsv"; exit 1; }
  file=$(cut -f2 <<< "$row")
  old=$(cut -f6 <<< "$row")
  new=$(cut -f7 <<< "$row")
  copy="${id}_$(basename "$file")"
  suffix=""
  [[ -f "$id.sby" ]] && suffix="_$id"
  OLD="$old" NEW="$new" SUFFIX="$suffix" python3 - "../../$file" "$copy" <<'PY'
import os, sys
source, target = sys.argv[1], sys.argv[2]
lines = open(source).read().split("\n")
hits = [i for i, text in enumerate(lines) if text.strip() == os.environ["OLD"]]
if len(hits) != 1:
    sys.exit(f"{source}: the mutated line is not found exactly once")
text = lines[hits[0]]
lines[hits[0]] = text[: len(text) - len(text.lstrip())] + os.environ["NEW"]
if os.environ["SUFFIX"]:
    name = os.path.basename(source).removesuffix(".sv")
    heads = [i for i, text in enumerate(lines) if text.split(" ")[:2] == ["module", name]]
    if len(heads) != 1:
        sys.exit(f"{source}: the module line is not found exactly once")
    lines[heads[0]] = lines[heads[0]].replace(f"module {name}", f"module {name}" + os.environ["SUFFIX"], 1)
open(target, "w").write("\n".join(lines))
PY
  rm -rf "$id"
  if [[ -n "$suffix" ]]; then
    sby -f "$id.sby" > "$id.log" 2>&1 || { tail -5 "$id.log"; echo "mutant $id: not proved equivalent"; exit 1; }
    grep -q "DONE (PASS" "$id.log" || { echo "mutant $id: no pass in the sby log"; exit 1; }
    grep -q "successful proof by k-induction" "$id.log" || { echo "mutant $id: no unbounded proof in the sby log"; exit 1; }
  else
    eqy -f "$id.eqy" > "$id.log" 2>&1 || { tail -5 "$id.log"; echo "mutant $id: not proved equivalent"; exit 1; }
    grep -q "DONE (PASS" "$id.log" || { echo "mutant $id: no pass in the eqy log"; exit 1; }
  fi
  echo "mutant $id: proved equivalent"
done
