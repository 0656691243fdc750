#!/usr/bin/env bash
# =============================================================================
# merge.sh : check coverage runs and merge their data
# =============================================================================
dir=$1
known=" $2 "
shift 2

status=0
data=()
: > "$dir/runs.txt"
rm -f "$dir/merged.dat"

# Run results
for test in "$@"; do
  result="$dir/run/$test.result"
  if [ ! -f "$result" ]; then
    line="FAIL no result (build or run did not finish)"
  else
    line=$(cat "$result")
  fi
  case "$line" in
    PASS*)
      if [ -s "$dir/run/$test.dat" ]; then
        data+=("$dir/run/$test.dat")
      else
        line="FAIL no coverage data"
      fi
      ;;
  esac
  case "$line" in
    PASS*) ;;
    *)
      if [[ "$known" == *" $test "* ]]; then
        line="$line (known failure, not merged)"
      else
        status=1
      fi
      ;;
  esac
  printf '%-40s %s\n' "$test" "$line" >> "$dir/runs.txt"
done

grep -v ' PASS' "$dir/runs.txt"
echo "$(grep -c ' PASS' "$dir/runs.txt") of $# runs passed with coverage data"

# Merge and annotate
if [ ${#data[@]} -eq 0 ]; then
  echo "no coverage data to merge"
  exit 1
fi
if ! verilator_coverage --write "$dir/merged.dat" "${data[@]}" > "$dir/merge.log" 2>&1; then
  cat "$dir/merge.log"
  echo "merge failed"
  exit 1
fi
rm -rf "$dir/annotated"
if ! verilator_coverage --annotate "$dir/annotated" --annotate-min 1 "$dir/merged.dat" \
    >> "$dir/merge.log" 2>&1; then
  cat "$dir/merge.log"
  echo "annotation failed"
  exit 1
fi
exit $status
