#!/usr/bin/env bash
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../.." && pwd)"
cd "$root"

table="${MUTANT_TABLE:-dv/mutants/table.tsv}"
out="${MUTANT_OUT:-build/mutants}"
timeout="${MUTANT_TIMEOUT:-300}"
jobs="${JOBS:-$(nproc)}"
lists=(--list dv/tests/tests.list)
for list in dv/unit/*/tests.list dv/tests/top.list; do
  if [ -f "$list" ]; then
    lists+=(--list "$list")
  fi
done

for variable in SIM_RUN SIM_BUILD_CHECK SIM_RANDOM_INIT; do
  if [ -z "${!variable:-}" ]; then
    echo "$variable is not set: run this through 'make mutants'" >&2
    exit 1
  fi
done

run_tests() {
  python3 scripts/run_tests.py "${lists[@]}" --timeout "$timeout" \
    --run "$SIM_RUN" --random-init "$SIM_RANDOM_INIT" "$@"
}

# ONE MUTANT
# Called back through xargs with the row's id and test.
if [ "${1:-}" = "--one" ]; then
  id="$2"
  test_name="$3"
  dir="$out/$id"
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  for entry in *; do
    case "$entry" in
      rtl | build) ;;
      *) ln -s "$root/$entry" "$dir/$entry" ;;
    esac
  done

  set +e
  python3 "$here/mutate.py" apply --table "$table" --root "$dir" "$id" >"$dir/apply.log"
  applied=$?
  set -e
  if [ $applied -eq 3 ]; then
    status="line-gone"
  elif [ $applied -ne 0 ]; then
    status="apply-error"
  else
    run_tests --only "$test_name" --root "$dir" --log-dir "$dir/log" \
      --results "$dir/result.tsv" --jobs 1 --check-build "$SIM_BUILD_CHECK" \
      >"$dir/runner.log" 2>&1 || true
    case "$(cut -f2 "$dir/result.tsv" 2>/dev/null)" in
      FAIL) status="killed" ;;
      PASS) status="survived" ;;
      TIMEOUT) status="timeout" ;;
      BUILD-ERROR) status="no-build" ;;
      *) status="runner-error" ;;
    esac
  fi
  printf '%s\t%s\t%s\n' "$id" "$status" "$test_name" >"$dir/status"
  exit 0
fi

# ENABLED ROWS
if [ ! -f "$table" ]; then
  echo "mutant table $table is missing" >&2
  exit 1
fi
mkdir -p "$out"
python3 "$here/mutate.py" rows --table "$table" "$@" >"$out/rows.tsv"
if [ ! -s "$out/rows.tsv" ]; then
  echo "mutants: no enabled rows in $table"
  exit 0
fi
if awk -F'\t' '$2 == ""' "$out/rows.tsv" | grep -q .; then
  echo "enabled rows without a catching test:" >&2
  awk -F'\t' '$2 == "" {print "  " $1}' "$out/rows.tsv" >&2
  exit 1
fi

# BASELINE
# Every catching test must pass on the unchanged RTL, or its kills mean nothing.
mapfile -t tests < <(cut -f2 "$out/rows.tsv" | sort -u)
only=()
for test_name in "${tests[@]}"; do
  only+=(--only "$test_name")
done
echo "baseline: ${tests[*]}"
run_tests "${only[@]}" --root . --log-dir "$out/baseline" \
  --results "$out/baseline.tsv" --jobs "$jobs" >"$out/baseline.log" 2>&1 || true
if [ ! -s "$out/baseline.tsv" ]; then
  echo "the baseline run failed, see $out/baseline.log" >&2
  exit 1
fi

# MUTANTS
awk -F'\t' 'NR == FNR { ok[$1] = ($2 == "PASS"); next } ok[$2] { print $1 "\t" $2 }' \
  "$out/baseline.tsv" "$out/rows.tsv" >"$out/runnable.tsv"
if [ -s "$out/runnable.tsv" ]; then
  tr '\t' '\n' <"$out/runnable.tsv" |
    xargs -n 2 -P "$jobs" bash "$here/run.sh" --one
fi

# REPORT
: >"$out/results.tsv"
while IFS=$'\t' read -r id test_name unit; do
  if [ -f "$out/$id/status" ] && grep -q "^$id	" "$out/runnable.tsv"; then
    status="$(cut -f2 "$out/$id/status")"
  else
    status="baseline-failed"
  fi
  printf '%s\t%s\t%s\t%s\n' "$id" "$status" "$unit" "$test_name" >>"$out/results.tsv"
  printf '%-6s %-16s %-12s %s\n' "$id" "$status" "$unit" "$test_name"
done <"$out/rows.tsv"

total=$(wc -l <"$out/results.tsv")
killed=$(awk -F'\t' '$2 == "killed"' "$out/results.tsv" | wc -l)
echo "mutants: $killed of $total killed; the others are listed above"
echo "results are in $out/results.tsv, logs in $out/ID/"
if [ "$killed" -ne "$total" ]; then
  exit 1
fi
