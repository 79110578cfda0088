#!/usr/bin/env bash
# Formal proofs and planted faults

set -uo pipefail

mode=${1:-proofs}
out=build/formal
jobs=${FORMAL_JOBS:-2}
limit=${FORMAL_LIMIT:-600}
proofs=${FORMAL_PROOFS:-plc map fifo brx}
faults=${FORMAL_FAULTS:-plc map fifo brx}

# Write the package at the reduced sizes and refuse a substitution that no longer matches
reduce_package() {
  local target=$1
  mkdir -p "$(dirname "$target")"
  sed -e 's/\(NUM_QUEUES = \)1024;/\18;/' \
    -e 's/\(NUM_ONUS = \)256;/\12;/' \
    -e 's/\(MAX_GRANTS = \)512;/\116;/' \
    -e 's/\(PERIODIC_ENTRIES = \)128;/\12;/' \
    -e 's/\(MAP_RECORDS = \)1024;/\116;/' \
    -e 's/\(MAX_EQD_PER_FRAME = \)8;/\12;/' \
    -e 's/\(FH_QUEUES = \)64;/\14;/' \
    rtl/elw_pkg.sv > "$target"
  local count
  count=$(diff rtl/elw_pkg.sv "$target" | grep -c '^>')
  if [ "$count" -ne 7 ]; then
    echo "formal: $count of 7 package sizes reduced, check rtl/elw_pkg.sv"
    return 1
  fi
}

# Run one proof in a tree that holds rtl/ and dv/formal/, and print its status and time
run_proof() {
  local tree=$1 proof=$2 label=$3
  local start status
  start=$(date +%s)
  (cd "$tree/dv/formal" && timeout "$limit" sby -f -d "../../$out/$proof" "$proof.sby" \
    > "../../$out/$proof.log" 2>&1)
  status=$(cat "$tree/$out/$proof/status" 2>/dev/null | cut -d' ' -f1)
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
      result=$(run_proof "$tree" "$proof" "fault $name")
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
