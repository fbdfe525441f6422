#!/usr/bin/env bash
# Mutant equivalence proof
set -euo pipefail

usage() {
  echo "usage: $0 ROW, run from the top of the tree" >&2
  exit 2
}

[ $# -eq 1 ] || usage
row=$1
table=dv/mutants/mutants.tsv
config=formal/mutants/$row/proof.eqy
miter=formal/mutants/$row/proof.sby
out=${FORMAL_OUT:-build/formal/mutants}/$row
[ -f "$table" ] && { [ -f "$config" ] || [ -f "$miter" ]; } || usage

# Look up the row
entry=$(awk -F'\t' -v id="$row" '$1 == id' "$table")
[ -n "$entry" ] || { echo "prove: $row is not in $table" >&2; exit 1; }
IFS=$'\t' read -r _ _ file line _ _ old new _ <<< "$entry"
echo "prove: $row, $file line $line"

# Put the mutated file beside a link to the original sources
rm -rf "$out"
mkdir -p "$out/mutant/$(dirname "$file")"
ln -s "$PWD/rtl" "$out/rtl"
OLD=$old NEW=$new TARGET=$line perl -pe '
  if ($. == $ENV{TARGET}) {
    my ($lead, $text) = /^(\s*)(.*?)\s*$/;
    die "prove: line $ENV{TARGET} does not hold the row text\n" unless $text eq $ENV{OLD};
    $_ = $lead . $ENV{NEW} . "\n";
  }
' "$file" > "$out/mutant/$file"
find "formal/mutants/$row" -maxdepth 1 -name '*.sv' -exec cp {} "$out/" \;

# An sby proof gets the mutated module under a name of its own beside the original, for a miter
if [ -f "$miter" ]; then
  module=$(basename "$file" .sv)
  sed -E "s/^module ${module}([^a-zA-Z0-9_]|$)/module ${module}_mutant\1/" "$out/mutant/$file" > "$out/${module}_mutant.sv"
  cp "$miter" "$out/proof.sby"
  echo "prove: running the proof in $out"
  if (cd "$out" && sby -f proof.sby > sby.log 2>&1); then
    echo "prove: $row proved, as formal/mutants/$row/README states"
  else
    tail -n 20 "$out/sby.log"
    echo "prove: $row not proven, see $out/sby.log" >&2
    exit 1
  fi
  exit 0
fi
cp "$config" "$out/proof.eqy"

# Prove
echo "prove: running the equivalence check in $out"
if (cd "$out" && eqy -j "${FORMAL_JOBS:-$(nproc)}" -f proof.eqy > eqy.log 2>&1); then
  echo "prove: $row is equivalent to the original design"
else
  tail -n 20 "$out/eqy.log"
  echo "prove: $row not proven, see $out/eqy.log" >&2
  exit 1
fi
