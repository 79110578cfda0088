#!/usr/bin/env bash
# Mutant runner

set -u
cd "$(dirname "$0")/../.."
repo=$(pwd)
table=$(realpath "${1:-dv/mutants/mutants.tsv}")
build_dir=$(realpath -m "${BUILD_DIR:-build}")
out=$build_dir/mutants
build_limit=${MUTANT_BUILD_LIMIT:-900}
run_floor=${MUTANT_RUN_LIMIT:-120}
run_factor=${MUTANT_RUN_FACTOR:-10}
cycle_factor=${MUTANT_CYCLE_FACTOR:-3}
cores=$(nproc)
# Run two rows at a time even on two cores. A row spends most of its time in single-threaded
# steps, Verilator's front end and the bench run, which would leave the second core idle.
parallel=${MUTANT_PARALLEL:-$((cores > 3 ? cores / 2 : 2))}
waiver_limit=2

# A line of a failed check, an assertion or the watchdog in the output of any unit bench
failure='FAIL|ERROR|%Error|%Fatal'
rm -rf "$out"
mkdir -p "$out"
started=$(date +%s)

# Share the compiler cache of make test, which CI runs first in the same build folder. The
# builds below use its flags, so a baseline compiles nothing and a mutant only the files it changes.
if command -v ccache > /dev/null 2>&1; then
  export OBJCACHE=ccache
  export CCACHE_DIR=$build_dir/ccache
  echo "mutants: ccache in $CCACHE_DIR"
else
  echo "mutants: ccache not found, so every build compiles the whole bench"
fi

# Copy rtl/ and one unit bench with what its file list names
stage() {
  local dir=$1 unit=$2 path
  mkdir -p "$dir/dv/unit" "$dir/dv/mutants" "$dir/syn"
  cp "$repo/Makefile" "$dir/"
  cp "$repo/dv/mutants/mutants.mk" "$dir/dv/mutants/"
  cp "$repo/syn/syn.mk" "$dir/syn/"
  cp -r "$repo/rtl" "$dir/"
  cp -r "$repo/dv/unit/$unit" "$dir/dv/unit/"
  for path in $(sed -E 's/^\+incdir\+//; s/^-f[[:space:]]+//' "$repo/dv/unit/$unit/tb.f" | grep -E '^dv/' | grep -v "^dv/unit/$unit/"); do
    mkdir -p "$dir/$(dirname "$path")"
    cp -r "$repo/$path" "$dir/$path"
  done

  # Give the Makefile its formal include and every bench its watchdog
  mkdir -p "$dir/dv/formal"
  cp "$repo/dv/formal/formal.mk" "$dir/dv/formal/"
  cp -r "$repo/dv/common" "$dir/dv/"
}

# Add the user and system seconds of a /usr/bin/time record, rounded up
cpu_seconds() {
  [ -s "$1" ] && tail -1 "$1" | awk '{ printf "%d\n", $1 + $2 + 0.999 }' || echo 0
}

# Build and run a unit test in a copy. Print its verdict, the wall seconds of its run, the CPU
# seconds of its build and of its run, and the simulated nanoseconds at its end.
run_test() {
  local dir=$1 unit=$2 limit=$3 plusargs=$4
  if ! (cd "$dir" && exec timeout "$build_limit" /usr/bin/time -f '%U %S' -o "$dir.build-time" \
    make -s "unit-build-$unit" BUILD_DIR=build JOBS=2) > "$dir.log" 2>&1; then
    echo "no-build 0 $(cpu_seconds "$dir.build-time") 0 0"
    return
  fi

  # Run in a process group of its own with line-buffered output, so that a failed check shows
  # at once and a stop reaches the simulator
  setsid stdbuf -oL /usr/bin/time -f '%U %S' -o "$dir.run-time" \
    make -s -C "$dir" "unit-run-$unit" BUILD_DIR=build UNIT_PLUSARGS="$plusargs" >> "$dir.log" 2>&1 &
  local pid=$! begin stopped=
  begin=$(date +%s)

  # Stop the bench at its first failed check, which already decides the verdict. Stop it also
  # past the wall-clock limit, which fails the row, because a hang is for the bench watchdog
  # to catch.
  while kill -0 "$pid" 2> /dev/null; do
    sleep 1
    if grep -Eq "$failure" "$dir.log"; then
      stopped=check
    elif [ $(($(date +%s) - begin)) -gt "$limit" ]; then
      stopped=limit
    else
      continue
    fi
    kill -TERM -- "-$pid" 2> /dev/null
    break
  done
  wait "$pid"
  local rc=$? seconds ended
  seconds=$(($(date +%s) - begin))
  ended=$(sed -nE 's/^unit watchdog: bench ended at ([0-9]+) ns$/\1/p' "$dir.log" | tail -1)
  local verdict=pass
  if [ "$stopped" = limit ]; then
    verdict=timeout
  elif [ "$stopped" = check ] || [ "$rc" -ne 0 ] || grep -Eq "$failure" "$dir.log"; then
    verdict=fail
  fi
  echo "$verdict $seconds $(cpu_seconds "$dir.build-time") $(cpu_seconds "$dir.run-time") ${ended:-0}"
}

# Build and run the unmutated unit test, so that a broken bench cannot pass for a kill, and
# measure the simulated time that sets the watchdog of its mutants
run_baseline() {
  local unit=$1
  local dir=$out/baseline-$unit
  stage "$dir" "$unit"
  local verdict seconds build_cpu run_cpu ended
  read -r verdict seconds build_cpu run_cpu ended <<< "$(run_test "$dir" "$unit" "$build_limit" "")"
  rm -rf "$dir"
  if [ "$verdict" = pass ] && [ "$ended" -eq 0 ]; then
    verdict=no-watchdog
  fi
  echo "$verdict $seconds $build_cpu $run_cpu $ended" > "$out/baseline-$unit.verdict.part"
  mv "$out/baseline-$unit.verdict.part" "$out/baseline-$unit.verdict"
  echo "baseline $unit: $verdict, ${seconds} s and $ended ns of simulation, CPU $build_cpu s build and $run_cpu s run"
}

# Print file and line of every line whose trimmed text is OLD
find_text() {
  (cd "$repo" && awk '
    {
      text = $0
      sub(/^[ \t]+/, "", text)
      sub(/[ \t]+$/, "", text)
      if (text == ENVIRON["OLD"]) {
        print FILENAME "\t" FNR
      }
    }' "$@")
}

# Find the row's line by number, else by its text in the named file, else in the unit's other files,
# taking the nearest of several hits
locate() {
  local unit=$1 file=$2 line=$3
  local others=() hits= path
  [ -f "$repo/$file" ] || file=
  if [ -n "$file" ] && [ "$(sed -n "${line}p" "$repo/$file" | sed -E 's/^[[:space:]]+//; s/[[:space:]]+$//')" = "$OLD" ]; then
    printf '%s\t%s\n' "$file" "$line"
    return
  fi
  [ -n "$file" ] && hits=$(find_text "$file")
  if [ -z "$hits" ]; then
    for path in "$repo"/rtl/elw_"$unit"*.sv; do
      path=rtl/$(basename "$path")
      [ -f "$repo/$path" ] && [ "$path" != "$file" ] && others+=("$path")
    done
    ((${#others[@]})) && hits=$(find_text "${others[@]}")
  fi
  case $(printf '%s' "$hits" | grep -c .) in
    0) echo gone ;;
    1) echo "$hits" ;;
    *) nearest "$line" "$hits" ;;
  esac
}

# Pick the hit nearest the row's line number, since an edit above a line moves it by a few lines
# and the same text may stand twice in one file. Hits in two files or at equal distance stay ambiguous.
nearest() {
  printf '%s\n' "$2" | awk -F'\t' -v line="$1" '
    {
      files[$1] = 1
      distance = $2 - line
      if (distance < 0) distance = -distance
      if (NR == 1 || distance < best) { best = distance; hit = $0; ties = 0 }
      else if (distance == best) ties = 1
    }
    END {
      count = 0
      for (name in files) count++
      print (count == 1 && !ties) ? hit : "ambiguous"
    }'
}

# List the RTL sources a unit bench compiles, following nested file lists
rtl_sources() {
  local entry
  while read -r entry; do
    case $entry in
      -f\ *) rtl_sources < "$repo/${entry#-f }" ;;
      rtl/*.sv) echo "$entry" ;;
    esac
  done
}

# Prove with eqy that the mutated module equals the original in synthesis, and print
# proved, or refuted when the proof fails or cannot finish. Both sides split their
# multi-bit cells and drop every bit that reaches no output, so that a fault confined
# to an unread bit of a register is not refuted by the name match of that register.
prove_equivalent() {
  local id=$1 dir=$2 target=$3 unit=$4
  local top sources
  top=$(basename "$target" .sv)
  sources=$(rtl_sources < "$repo/dv/unit/$unit/tb.f" | tr '\n' ' ')
  cat > "$out/$id.eqy" << CONFIG
[gold]
read_slang -I $repo/rtl $(printf "$repo/%s " $sources)--top $top -DSYNTHESIS
prep -top $top
splitcells
opt_clean

[gate]
read_slang -I $dir/rtl $(printf "$dir/%s " $sources)--top $top -DSYNTHESIS
prep -top $top
splitcells
opt_clean

[strategy sat]
use sat
CONFIG
  if (cd "$out" && TMPDIR=/tmp timeout "$build_limit" /usr/bin/time -f '%U %S' -o "$out/$id.eqy-time" \
    eqy -j 2 -d "$id-eqy" "$id.eqy") > "$out/$id.eqy.log" 2>&1 &&
    grep -q "Successfully proved designs equivalent" "$out/$id.eqy.log"; then
    echo proved
  else
    echo refuted
  fi
}

# Plant one fault in a copy and run its test
run_mutant() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7 status=$8
  local dir=$out/$id begin verdict seconds=0 build_cpu=0 run_cpu=0 ended where target number proof=none
  begin=$(date +%s)
  read -r verdict seconds build_cpu run_cpu ended < "$out/baseline-$unit.verdict"
  if [ "$verdict" != pass ]; then
    echo "no-baseline 0 0 0 0 none" > "$out/$id.verdict"
    echo "$id $unit: not run, the $unit baseline gave $verdict"
    return
  fi
  local limit=$((run_factor * seconds > run_floor ? run_factor * seconds : run_floor))
  local watchdog=$((cycle_factor * ended))
  if [ "$test" != "unit-$unit" ]; then
    echo "bad-test 0 0 0 0 none" > "$out/$id.verdict"
    echo "$id $unit: test $test is not the unit bench unit-$unit"
    return
  fi

  where=$(OLD=$old locate "$unit" "$file" "$line")
  case $where in
    gone | ambiguous)
      echo "line-$where 0 0 0 0 none" > "$out/$id.verdict"
      echo "$id $unit: line $where"
      return
      ;;
  esac
  IFS=$'\t' read -r target number <<< "$where"
  if [ "$target:$number" != "$file:$line" ]; then
    echo "$id $unit: line found at $target:$number"
  fi

  # Refuse a file the bench does not compile, where the fault could never show
  if ! rtl_sources < "$repo/dv/unit/$unit/tb.f" | grep -qx "$target"; then
    echo "line-outside 0 0 0 0 none" > "$out/$id.verdict"
    echo "$id $unit: $target is not compiled by the $unit bench"
    return
  fi

  stage "$dir" "$unit"
  rm "$dir/$target"
  NEW=$new LINE=$number awk '
    NR == ENVIRON["LINE"] + 0 {
      match($0, /^[ \t]*/)
      $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"]
    }
    { print }' "$repo/$target" > "$dir/$target"
  if diff "$repo/$target" "$dir/$target" > "$out/$id.diff"; then
    rm -rf "$dir"
    echo "no-change 0 0 0 0 none" > "$out/$id.verdict"
    echo "$id $unit: the new text leaves the line unchanged"
    return
  fi
  read -r verdict seconds build_cpu run_cpu _ <<< "$(run_test "$dir" "$unit" "$limit" "+watchdog_ns=$watchdog")"
  case $verdict in
    fail) verdict=killed ;;
    pass) verdict=survived ;;
  esac
  if [ "$verdict" = survived ] && [[ $status == equivalent:* ]]; then
    proof=$(prove_equivalent "$id" "$dir" "$target" "$unit")
    echo "$id $unit: eqy $proof the survivor equivalent"
  fi
  rm -rf "$dir"
  local proof_cpu
  proof_cpu=$(cpu_seconds "$out/$id.eqy-time")
  echo "$verdict $seconds $(($(date +%s) - begin)) $build_cpu $((run_cpu + proof_cpu)) $proof" > "$out/$id.verdict"
  echo "$id $unit: $verdict in $(($(date +%s) - begin)) s, CPU $build_cpu s build and $((run_cpu + proof_cpu)) s run and proof"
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
echo "mutants: ${#rows[@]} rows, $(echo "$units" | wc -l) baselines, $parallel at a time on $cores cores, load $(cut -d' ' -f1-3 /proc/loadavg)"

# Weigh a unit by the size of the sources its bench compiles
weigh() {
  local list=dv/unit/$1/tb.f
  {
    grep -hv '^[+-]' "$list"
    grep -h '^-f ' "$list" | cut -d' ' -f2 | xargs -r grep -hv '^[+-]'
  } | xargs cat | wc -c
}

# Queue every baseline ahead of the mutants, heaviest bench first
declare -A weight
for unit in $units; do
  weight[$unit]=$(weigh "$unit")
done
pending=()
while IFS=$'\t' read -r _ type item; do
  pending+=("$type:$item")
done < <(
  for unit in $units; do
    printf '%s\t0\t%s\n' "${weight[$unit]}" "$unit"
  done
  for index in "${!rows[@]}"; do
    printf '%s\t1\t%s\n' "${weight[$(cut -f2 <<< "${rows[$index]}")]}" "$index"
  done | sort -s -t $'\t' -k1,1nr -k2,2n
)

# Start the first queued item that can run, a mutant only once its baseline is done
while ((${#pending[@]})); do
  if [ "$(jobs -rp | wc -l)" -lt "$parallel" ]; then
    for position in "${!pending[@]}"; do
      item=${pending[$position]}
      if [ "${item%%:*}" = 0 ]; then
        run_baseline "${item#*:}" < /dev/null &
      else
        IFS=$'\t' read -r id unit file line _ _ old new test status <<< "${rows[${item#*:}]}"
        [ -f "$out/baseline-$unit.verdict" ] || continue
        run_mutant "$id" "$unit" "$file" "$line" "$old" "$new" "$test" "$status" < /dev/null &
      fi
      unset "pending[$position]"
      continue 2
    done
  fi
  sleep 1
done
wait

# Count kills, proofs and waivers against everything else
passed=0
failed=0
waived=0
summary=$out/summary.tsv
printf 'id\tunit\tverdict\tsimulation_s\ttotal_s\tcounted\tbuild_cpu_s\trun_cpu_s\n' > "$summary"
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id unit _ _ _ _ _ _ _ status <<< "$row"
  read -r verdict seconds total build_cpu run_cpu proof < "$out/$id.verdict"
  counted=failed
  reason=${status#*:}
  case $verdict:$status in
    killed:equivalent:*)
      counted=passed
      echo "mutants: $id is marked equivalent but was killed"
      ;;
    killed:*)
      counted=passed
      ;;
    survived:equivalent:* | survived:waived:*)
      if [ -z "${reason// /}" ]; then
        echo "mutants: $id gives no reason for ${status%%:*}"
      elif [ "${status%%:*}" = equivalent ] && [ "$proof" = proved ]; then
        counted=equivalent
      elif [ "${status%%:*}" = equivalent ]; then
        echo "mutants: $id is marked equivalent but eqy did not prove it, see $out/$id.eqy.log"
      else
        waived=$((waived + 1))
        counted=waived
        if [ "$waived" -gt "$waiver_limit" ]; then
          echo "mutants: $id is waived past the $waiver_limit waivers allowed"
          counted=failed
        fi
      fi
      ;;
  esac
  if [ "$counted" = failed ]; then
    failed=$((failed + 1))
  else
    passed=$((passed + 1))
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$verdict" "$seconds" "$total" "$counted" "$build_cpu" \
    "$run_cpu" >> "$summary"
done

# Record the verdicts in the table's status column when asked
if [ "${MUTANT_RECORD:-0}" = 1 ]; then
  awk -F '\t' -v OFS='\t' '
    FNR == NR {
      if (FNR > 1 && $3 ~ /^(killed|survived|timeout)$/) {
        verdict[$1] = $3
      }
      next
    }
    /^#/ || /^id\t/ || !($1 in verdict) {
      print
      next
    }
    $10 ~ /^(equivalent|waived):/ && verdict[$1] != "killed" {
      print
      next
    }
    {
      $10 = verdict[$1]
      print
    }' "$summary" "$table" > "$out/table.tsv"
  cp "$out/table.tsv" "$table"
  echo "mutants: verdicts recorded in $table"
fi

elapsed=$(($(date +%s) - started))
count() {
  awk -F '\t' -v verdict="$1" -v counted="$2" \
    'NR > 1 && (verdict == "" || $3 == verdict) && (counted == "" || $6 == counted) { n++ } END { print n + 0 }' "$summary"
}
{
  echo "rows: ${#rows[@]}"
  echo "killed: $(count killed '')"
  echo "equivalent, proved by eqy: $(count '' equivalent)"
  echo "waived: $(count '' waived)"
  echo "survived without proof or waiver: $(count survived failed)"
  echo "timed out: $(count timeout '')"
  echo "did not build: $(count no-build '')"
  echo "line gone: $(count line-gone '')"
  echo "line ambiguous: $(count line-ambiguous '')"
  echo "baseline failed: $(count no-baseline '')"
  echo "test not a unit bench: $(count bad-test '')"
  echo "line outside the bench: $(count line-outside '')"
  echo "line unchanged: $(count no-change '')"
  echo "CPU of the mutants: $(awk -F '\t' 'NR > 1 { b += $7; r += $8 } END { print b " s build, " r " s run and proof" }' "$summary")"
  echo "CPU of the baselines: $(cat "$out"/baseline-*.verdict | awk '{ b += $3; r += $4 } END { print b " s build, " r " s run" }')"
  echo "wall time: ${elapsed} s with $parallel at a time on $cores cores, load $(cut -d' ' -f1-3 /proc/loadavg) at the end"
} > "$out/summary.txt"
sed 's/^/mutants: /' "$out/summary.txt"
awk -F '\t' 'NR > 1 && $6 == "failed" { print "  failed: " $1 " " $2 " " $3 }' "$summary"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
