#!/usr/bin/env bash
# Mutant runner

set -u
cd "$(dirname "$0")/../.."
repo=$(pwd)
table=$(realpath "${1:-dv/mutants/mutants.tsv}")
out=$(realpath -m "${BUILD_DIR:-build}")/mutants
build_limit=${MUTANT_BUILD_LIMIT:-900}
run_limit=${MUTANT_RUN_LIMIT:-300}
parallel=${MUTANT_PARALLEL:-4}
rm -rf "$out"
mkdir -p "$out"
started=$(date +%s)

# Copy the files a unit test reads into a fresh folder
stage() {
  mkdir -p "$1"
  cp -r "$repo/Makefile" "$repo/rtl" "$repo/dv" "$1/"
}

# Run a unit test in a copy and print pass, fail, build or timeout
run_test() {
  local dir=$1 unit=$2 test=$3
  (cd "$dir" && exec timeout "$build_limit" make -s "$test" BUILD_DIR=build JOBS=2) > "$dir.log" 2>&1 &
  local pid=$! running=0 expired=0

  # Stop a simulation that outlives the run limit, because a bench watchdog counted in
  # simulated time can lie far beyond it in wall-clock time
  while kill -0 "$pid" 2> /dev/null; do
    sleep 2
    if [ "$running" -eq 0 ] && grep -q "^unit $unit: running" "$dir.log"; then
      running=$(date +%s)
    elif [ "$running" -ne 0 ] && [ $(($(date +%s) - running)) -gt "$run_limit" ]; then
      expired=1
      kill -TERM "$pid" 2> /dev/null
    fi
  done
  wait "$pid"
  local rc=$?
  if [ "$rc" -eq 124 ] || [ "$expired" -eq 1 ]; then
    echo timeout
  elif ! grep -q "^unit $unit: running" "$dir.log"; then
    echo build
  elif [ "$rc" -eq 0 ]; then
    echo pass
  else
    echo fail
  fi
}

# Check the unmutated unit test, so that a broken bench cannot pass for a kill
run_baseline() {
  local unit=$1
  local dir=$out/baseline-$unit
  stage "$dir"
  local verdict
  verdict=$(run_test "$dir" "$unit" "unit-$unit")
  rm -rf "$dir"
  echo "$verdict" > "$out/baseline-$unit.verdict"
  echo "baseline $unit: $verdict"
}

# Plant one fault in a copy and run its test
run_mutant() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local dir=$out/$id
  local begin
  begin=$(date +%s)
  stage "$dir"
  local verdict
  # Find the line at its number, or as the one line with that text if it moved
  if OLD=$old NEW=$new LINE=$line awk '
      {
        line[NR] = $0
        text = $0
        sub(/^[ \t]+/, "", text)
        sub(/[ \t]+$/, "", text)
        if (text == ENVIRON["OLD"]) {
          matches++
          last = NR
        }
        if (text == ENVIRON["OLD"] && NR == ENVIRON["LINE"] + 0) {
          target = NR
        }
      }
      END {
        if (!target && matches == 1) {
          target = last
        }
        for (i = 1; i <= NR; i++) {
          if (i == target) {
            match(line[i], /^[ \t]*/)
            line[i] = substr(line[i], 1, RLENGTH) ENVIRON["NEW"]
          }
          print line[i]
        }
        exit !target
      }' "$repo/$file" > "$dir/$file"; then
    diff "$repo/$file" "$dir/$file" > "$out/$id.diff"
    case $(run_test "$dir" "$unit" "$test") in
      fail) verdict=killed ;;
      pass) verdict=survived ;;
      timeout) verdict=timeout ;;
      *) verdict=no-build ;;
    esac
  else
    verdict=line-gone
  fi
  rm -rf "$dir"
  echo "$verdict $(($(date +%s) - begin))" > "$out/$id.verdict"
  echo "$id $unit $verdict"
}

# Read the table rows
rows=()
while IFS= read -r row; do
  case $row in
    '#'* | id$'\t'* | '') ;;
    *) rows+=("$row") ;;
  esac
done < "$table"
units=$(printf '%s\n' "${rows[@]}" | cut -f2 | sort -u)
echo "mutants: ${#rows[@]} rows, $(echo "$units" | wc -l) baselines, $parallel at a time"

# Weigh a unit by the size of the sources its bench compiles
weigh() {
  local list=dv/unit/$1/tb.f
  {
    grep -hv '^[+-]' "$list"
    grep -h '^-f ' "$list" | cut -d' ' -f2 | xargs -r grep -hv '^[+-]'
  } | xargs cat | wc -c
}

# Wait for a free slot
throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
    wait -n
  done
}

# Start the heaviest benches first so that no long build is left for the end
declare -A weight
for unit in $units; do
  weight[$unit]=$(weigh "$unit")
done
queue=$(
  for unit in $units; do
    printf '%s\t0\t%s\n' "${weight[$unit]}" "$unit"
  done
  for index in "${!rows[@]}"; do
    printf '%s\t1\t%s\n' "${weight[$(cut -f2 <<< "${rows[$index]}")]}" "$index"
  done
)
queue=$(sort -s -t $'\t' -k1,1nr -k2,2n <<< "$queue")

while IFS=$'\t' read -r _ type item; do
  throttle
  if [ "$type" = 0 ]; then
    run_baseline "$item" < /dev/null &
  else
    IFS=$'\t' read -r id unit file line _ _ old new test _ <<< "${rows[$item]}"
    run_mutant "$id" "$unit" "$file" "$line" "$old" "$new" "$test" < /dev/null &
  fi
done <<< "$queue"
wait

# Count kills, waivers and proofs against survivors
passed=0
failed=0
waived=0
summary=$out/summary.tsv
printf 'id\tunit\tverdict\tseconds\tcounted\n' > "$summary"
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id unit _ _ _ _ _ _ _ status <<< "$row"
  read -r verdict seconds < "$out/$id.verdict"
  baseline=$(cat "$out/baseline-$unit.verdict")
  counted=failed
  if [ "$verdict" = killed ] && [ "$baseline" = pass ]; then
    counted=passed
  elif [ "$verdict" = killed ]; then
    echo "mutants: $id kill does not count, the $unit baseline gave $baseline"
  elif [[ $verdict =~ ^(survived|timeout)$ && $status == equivalent* ]]; then
    counted=passed
  elif [[ $verdict =~ ^(survived|timeout)$ && $status == waived* ]]; then
    waived=$((waived + 1))
    if [ "$waived" -le 2 ]; then
      counted=passed
    else
      echo "mutants: $id is waived past the two waivers allowed"
    fi
  fi
  if [ "$counted" = passed ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$verdict" "$seconds" "$counted" >> "$summary"
done

elapsed=$(($(date +%s) - started))
killed=$(grep -c $'\tkilled\t' "$summary")
{
  echo "rows: ${#rows[@]}"
  echo "killed: $killed"
  echo "survived: $(grep -c $'\tsurvived\t' "$summary")"
  echo "timed out: $(grep -c $'\ttimeout\t' "$summary")"
  echo "did not build: $(grep -c $'\tno-build\t' "$summary")"
  echo "line gone: $(grep -c $'\tline-gone\t' "$summary")"
  echo "wall time: ${elapsed} s"
  echo "$passed passed, $failed failed"
} > "$out/summary.txt"
echo "mutants: $killed of ${#rows[@]} killed in ${elapsed} s, details in $summary"
grep -E $'\t(survived|timeout|no-build|line-gone)\t' "$summary" | cut -f1-3 | sed 's/^/  /'
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
