#!/usr/bin/env bash
# usage: dv/mutants/equiv.sh <table> <id> <work folder>, run from the repository root
set -euo pipefail

table=$1
id=$2
work=$3
here=$(dirname "$0")
export TMPDIR=/tmp

row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
if [ -z "$row" ]; then
  echo "equiv.sh: no row $id in $table" >&2
  exit 1
fi
IFS=$'\t' read -r _ _ _ file line old new _ status <<< "$row"
read -r -a unmatched <<< "$status"
unmatched=("${unmatched[@]:1}")
module=$(sed -n -E 's/^module[[:space:]]+([A-Za-z_][A-Za-z0-9_$]*).*/\1/p' "$file" | head -n 1)

# a package is proved through the first module that calls into it
if [ -z "$module" ]; then
  package=$(sed -n -E 's/^package[[:space:]]+([A-Za-z_][A-Za-z0-9_$]*).*/\1/p' "$file" | head -n 1)
  if [ -n "$package" ]; then
    user=$(grep -l -E "\b$package::" rtl/*.sv | grep -v -x -F "$file" | head -n 1 || true)
    [ -z "$user" ] ||
      module=$(sed -n -E 's/^module[[:space:]]+([A-Za-z_][A-Za-z0-9_$]*).*/\1/p' "$user" | head -n 1)
  fi
fi
if [ -z "$module" ]; then
  echo "equiv.sh: $file defines no module" >&2
  exit 1
fi

# mutated copy
rm -rf "$work"
mkdir -p "$work"
work=$(cd "$work" && pwd)
mutant=$work/$(basename "$file")
cp "$file" "$mutant"
if ! python3 "$here/mutate.py" apply "$mutant" "$line" "$old" "$new" > /dev/null; then
  echo "equiv.sh: line $line of $file is gone" >&2
  exit 1
fi

# sources the module needs, packages first
slang --quiet --top "$module" -DSYNTHESIS rtl/*.sv syn/macros/*.sv --Mmodule "$work/sources.txt" \
  --depfile-trim
gold=("$PWD/rtl/ppl_pkg.sv" "$PWD/rtl/ppl_twiddle_rom_pkg.sv")
gate=("${gold[@]}")
macros=()
while read -r source; do
  case $source in
    rtl/ppl_pkg.sv | rtl/ppl_twiddle_rom_pkg.sv) ;;
    syn/macros/*) macros+=("$PWD/$source") ;;
    "$file")
      gold+=("$PWD/$source")
      gate+=("$mutant")
      ;;
    *)
      gold+=("$PWD/$source")
      gate+=("$PWD/$source")
      ;;
  esac
done < "$work/sources.txt"

# SRAM macros are black boxes on both sides, so the proof covers the logic around them
blackboxes=
[ "${#macros[@]}" -eq 0 ] || blackboxes="read_verilog -sv -lib ${macros[*]};"

# Identical netlists are equivalent without a proof. A fault in an index that is out of range
# usually elaborates to the same netlist, so both sides are elaborated the same way and compared
# without their source locations before eqy is run.
for side in gold gate; do
  if [ "$side" = gold ]; then sources=("${gold[@]}"); else sources=("${gate[@]}"); fi
  yosys -q -p "$blackboxes read_slang -DSYNTHESIS --top $module ${sources[*]}; prep -top $module; memory_map;
    opt -full; clean -purge; attrmap -remove src; attrmap -modattr -remove src; rename -enumerate; write_rtlil $work/$side.il" \
    > "$work/$side.log" 2>&1 || {
    echo "equiv.sh: elaboration of the $side side failed, see $work/$side.log" >&2
    exit 1
  }
done
if cmp -s "$work/gold.il" "$work/gate.il"; then
  echo "$id: $module elaborates to an identical netlist, proven equivalent"
  exit 0
fi

# The sat strategy skips a partition that holds a memory, so case tables that proc turns into
# ROMs are mapped to logic first. A pass is an induction proof and holds for every cycle, while
# the depth only bounds the search and an induction that has not closed by then fails.
cat > "$work/$id.eqy" << EOF
[gold]
$blackboxes
read_slang -DSYNTHESIS --top $module ${gold[*]}
prep -top $module
memory_map

[gate]
$blackboxes
read_slang -DSYNTHESIS --top $module ${gate[*]}
prep -top $module
memory_map

[strategy sat]
use sat
depth 20
EOF

# Nets named after the word in the status column are no cut points. The fault changes them only
# where no output reads them, which a proof sees only with the registers that gate them inside.
if [ "${#unmatched[@]}" -gt 0 ]; then
  printf '\n[match *]\n' >> "$work/$id.eqy"
  for pattern in "${unmatched[@]}"; do
    printf 'gold-nomatch %s\n' "$pattern" >> "$work/$id.eqy"
  done
fi

# proven only when eqy passes and says so
if eqy -f -j "${JOBS:-$(nproc)}" -d "$work/eqy" "$work/$id.eqy" | tee "$work/eqy.log" &&
  grep -q 'Successfully proved designs equivalent' "$work/eqy.log"; then
  echo "$id: $module proven equivalent"
else
  echo "$id: $module not proven equivalent, see $work/eqy" >&2
  exit 1
fi
