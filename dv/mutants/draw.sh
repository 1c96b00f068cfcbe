#!/usr/bin/env bash
# usage: dv/mutants/draw.sh <count> <seed> [file ...], run from the repository root
# Without files the draw covers every RTL source. A later draw for new logic names its files.
set -euo pipefail

count=$1
seed=$2
shift 2
table=dv/mutants/mutants.tsv
here=$(dirname "$0")
tab=$'\t'
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# yes <seed> as the random source gives a visibly patterned shuffle, so the bytes come from
# AES in counter mode keyed by the seed, as the coreutils manual suggests
seeded() {
  local key=$1
  shift
  shuf --random-source=<(openssl enc -aes-256-ctr -md sha256 -pass pass:"$key" -nosalt \
    < /dev/zero 2> /dev/null) "$@"
}

# class, unit and the fastest test that builds the file
classify() {
  case $(basename "$1" .sv) in
    ppl_regs) echo "control front test-front-regs" ;;
    ppl_job_queue*) echo "control front test-front-job_queue" ;;
    ppl_completion*) echo "control front test-front-completion" ;;
    ppl_fifo) echo "control front test-front-fifo" ;;
    ppl_dma*) echo "control dma test-dma" ;;
    ppl_plan | ppl_plan_pkg | ppl_addr_gen) echo "control addr test-addr" ;;
    ppl_bank_map) echo "datapath addr test-addr" ;;
    ppl_digit_reverse) echo "datapath buffers test-buffers-load" ;;
    ppl_sram_sp) echo "datapath buffers test-buffers-sram" ;;
    ppl_buffer_pool_bank) echo "datapath buffers test-buffers-pool" ;;
    ppl_drain_convert) echo "datapath buffers test-buffers-drain" ;;
    ppl_drain_peak | ppl_bfp_out_shift) echo "datapath buffers test-parts" ;;
    ppl_buffer_pool) echo "control buffers test-buffers-pool" ;;
    ppl_load*) echo "control buffers test-buffers-load" ;;
    ppl_drain | ppl_drain_index | ppl_drain_window) echo "control buffers test-buffers-drain" ;;
    ppl_bfp_range) echo "datapath compute test-parts" ;;
    ppl_twiddle* | ppl_butterfly* | ppl_bfp) echo "datapath datapath test-datapath" ;;
    ppl_compute*) echo "control compute test-compute" ;;
  esac
}

# candidate sites, leaving out lines already in the table
if (($#)); then
  sources="$*"
else
  sources=$(ls rtl/*.sv | grep -v -e ppl_pkg.sv -e ppl_twiddle_rom_pkg.sv -e ppl_size_rom_pkg.sv \
    -e ppl_fft_top.sv)
fi
python3 "$here/mutate.py" sites $sources > "$work/sites"
if [ -f "$table" ]; then
  awk -F '\t' '$1 != "id" { print $4 "\t" $5 }' "$table" | sort -u > "$work/used"
else
  : > "$work/used"
fi
cut -f 1,2 "$work/sites" | sort -u -t "$tab" -k1,1 -k2,2n | grep -v -x -F -f "$work/used" \
  > "$work/lines" || true

for file in $sources; do
  read -r class _ <<< "$(classify "$file")"
  if [ -z "$class" ]; then
    echo "draw.sh: $file belongs to no unit" >&2
    exit 1
  fi
  grep -F "$file$tab" "$work/lines" >> "$work/$class" || true
done

# half of the draw is control logic, and an odd count gives control the extra row
control=$(( (count + 1) / 2 ))
{
  seeded "$seed" -n "$control" "$work/control"
  seeded "$seed" -n "$(( count - control ))" "$work/datapath"
} > "$work/drawn"

if [ -f "$table" ]; then
  last=$(awk -F '\t' '$1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
else
  last=0
  printf 'id\tunit\tclass\tfile\tline\told\tnew\ttest\tstatus\n'
fi

# one fault per line, picked uniformly among the sites of that line
while IFS=$'\t' read -r file line; do
  last=$((last + 1))
  read -r class unit test <<< "$(classify "$file")"
  pick=$(awk -F '\t' -v file="$file" -v line="$line" '$1 == file && $2 == line' "$work/sites" | seeded "$seed $file $line" -n 1)
  IFS=$'\t' read -r _ _ old new <<< "$pick"
  printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\tdrawn\n' "$last" "$unit" "$class" "$file" "$line" "$old" "$new" "$test"
done < "$work/drawn"
