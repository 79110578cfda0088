#!/usr/bin/env bash
# Formal proofs and planted faults

set -uo pipefail

mode=${1:-proofs}
out=build/formal
jobs=${FORMAL_JOBS:-2}
limit=${FORMAL_LIMIT:-600}
proofs=${FORMAL_PROOFS:-plc plc:cover cursor cursor:cover gaps gaps:cover merge merge:cover appends appends:cover reserve reserve:entries reserve:cover map fifo bundle brx}
faults=${FORMAL_FAULTS:-plc cursor gaps merge appends reserve map fifo bundle brx}
reduce=$PWD/syn/reduce_pkg.py

# Write the packages at the reduced sizes, failing on a size that the package no longer sets. The
# second one also narrows word positions and lengths to 6 bits for the gap-filling induction, and
# the third holds three periodic entries for the reserve's induction.
reduce_package() {
  local target=$1
  local sizes="NUM_QUEUES=8 NUM_ONUS=2 MAX_GRANTS=16 PERIODIC_ENTRIES=1 MAP_RECORDS=16
    MAX_EQD_PER_FRAME=2 FH_QUEUES=4"
  mkdir -p "$(dirname "$target")"
  python3 "$reduce" rtl/elw_pkg.sv "$target" $sizes > "${target%.sv}.log" 2>&1 &&
    python3 "$reduce" rtl/elw_pkg.sv "${target%.sv}_word.sv" $sizes WORDS_PER_FRAME=40 MAX_SPAN=8 \
      WORD_W=6 LEN_W=6 >> "${target%.sv}.log" 2>&1 &&
    python3 "$reduce" rtl/elw_pkg.sv "${target%.sv}_entries.sv" ${sizes/PERIODIC_ENTRIES=1/PERIODIC_ENTRIES=3} \
      >> "${target%.sv}.log" 2>&1 ||
    { cat "${target%.sv}.log"; return 1; }
}

# Run one proof, or one task of it after a colon, in a tree that holds rtl/ and dv/formal/, and
# print its status and time
run_proof() {
  local tree=$1 proof=$2 label=$3
  local file=${proof%%:*} task=
  local name=$file
  local start status
  if [ "$proof" != "$file" ]; then
    task=${proof#*:}
    name=$file-$task
  fi
  start=$(date +%s)
  (cd "$tree/dv/formal" && timeout "$limit" sby -f -d "../../$out/$name" "$file.sby" $task \
    > "../../$out/$name.log" 2>&1)
  status=$(cut -d' ' -f1 "$tree/$out/$name/status" 2>/dev/null)
  [ -n "$status" ] || status=TIMEOUT
  echo "$label: $status in $(($(date +%s) - start)) s"
}

export -f run_proof
export out limit

case $mode in
  proofs)
    reduce_package "$out/elw_pkg.sv" || exit 1
    echo "formal: proving $proofs, $jobs at a time, $limit s each"
    for proof in $proofs; do echo "$proof"; done |
      xargs -P "$jobs" -I{} bash -c 'run_proof . {} "formal {}"' | tee "$out/summary.txt"
    passed=$(grep -c ': PASS in' "$out/summary.txt")
    total=$(wc -l < "$out/summary.txt")
    echo "$passed of $total proofs passed"
    [ "$passed" -eq "$total" ] && [ "$total" -eq "$(echo $proofs | wc -w)" ]
    ;;
  faults)
    # Apply each planted fault to a copy of the RTL and expect its proof to fail
    mkdir -p "$out/faults"
    : > "$out/faults/summary.txt"
    for patch in $(for proof in $faults; do ls dv/formal/faults/"$proof"-*.patch; done); do
      name=$(basename "$patch" .patch)
      proof=${name%%-*}
      tree=$out/faults/$name
      rm -rf "$tree"
      mkdir -p "$tree/dv"
      cp -r rtl "$tree/rtl"
      cp -r dv/formal "$tree/dv/formal"
      if ! patch -s -p1 -d "$tree" < "$patch"; then
        echo "fault $name: patch does not apply" | tee -a "$out/faults/summary.txt"
        continue
      fi
      (cd "$tree" && reduce_package "$out/elw_pkg.sv") || exit 1
      # Use the proof's fault task where it has one, a bounded search that gives a trace
      task=$proof
      grep -q '^fault$' "dv/formal/$proof.sby" && task=$proof:fault
      result=$(run_proof "$tree" "$task" "fault $name")
      case $result in
        *": FAIL in"*) echo "$result, caught" ;;
        *) echo "$result, not caught" ;;
      esac | tee -a "$out/faults/summary.txt"
    done
    caught=$(grep -c ', caught$' "$out/faults/summary.txt")
    total=$(wc -l < "$out/faults/summary.txt")
    echo "$caught of $total planted faults caught"
    [ "$caught" -eq "$total" ]
    ;;
  *)
    echo "usage: run.sh [proofs|faults]"
    exit 1
    ;;
esac
