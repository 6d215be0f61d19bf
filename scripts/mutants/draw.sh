#!/usr/bin/env bash
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../.." && pwd)"
table="dv/mutants/table.tsv"
count=""
fill=()
since=()
while getopts "t:n:fc:" option; do
  case "$option" in
    t) table="$OPTARG" ;;
    n) count="$OPTARG" ;;
    f) fill=(--fill) ;;
    c) since=(--changed-since "$OPTARG") ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
if [ -z "$count" ] || [ $# -eq 0 ]; then
  echo "usage: $0 [-t TABLE] [-f] [-c REVISION] -n COUNT UNIT... or UNIT=FILE..." >&2
  exit 2
fi

cd "$root"
sources=()
for unit in "$@"; do
  # one named file of a unit
  if [[ "$unit" == *=* ]]; then
    if [ ! -f "${unit#*=}" ]; then
      echo "no RTL file ${unit#*=}" >&2
      exit 1
    fi
    sources+=("$unit")
    continue
  fi
  found=0
  for file in rtl/vd_"$unit".v rtl/vd_"$unit"_*.v; do
    if [ -f "$file" ]; then
      sources+=("$unit=$file")
      found=1
    fi
  done
  if [ $found -eq 0 ]; then
    echo "no RTL file for unit $unit" >&2
    exit 1
  fi
done

work="$(mktemp -d)"
trap 'rm -rf "$work"' EXIT

# CANDIDATES
python3 "$here/mutate.py" candidates --table "$table" "${since[@]}" "${sources[@]}" >"$work/all.tsv"

# SHUFFLE, control and data apart
for kind in control data; do
  awk -F'\t' -v kind="$kind" '$1 == kind' "$work/all.tsv" |
    shuf --random-source="$here/random_source" >"$work/$kind.tsv"
done

# APPEND
python3 "$here/mutate.py" append --table "$table" --count "$count" \
  --control "$work/control.tsv" --data "$work/data.tsv" "${fill[@]}"
