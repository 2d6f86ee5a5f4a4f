#!/usr/bin/env bash
# Formal proofs
set -euo pipefail
cd "$(dirname "$0")/../.."
export TMPDIR=/tmp
work=$(realpath -m "${1:-build}")/formal
jobs=${FORMAL_JOBS:-2}
proofs=${FORMAL_PROOFS:-$(cd dv/formal && ls *.sby | sed 's/\.sby$//')}

# Gather the sources in one folder, as every proof names its files by base name
rm -rf "$work"
mkdir -p "$work/src/reduced"
cp rtl/*/*.sv dv/formal/*.sv dv/formal/*.sby "$work/src/"

# Shrink the sizes for the proofs that take them from the packages, and stop if a size is no
# longer found. Each folder holds the copies for one group of proofs.
reduce() {
  local folder=$1 file=$2 name=$3 full=$4 small=$5
  sed "s/localparam int unsigned $name = $full;/localparam int unsigned $name = $small;/" \
    "$work/src/$folder/$file" > "$work/src/$folder/$file.new"
  if cmp -s "$work/src/$folder/$file" "$work/src/$folder/$file.new"; then
    echo "formal: $name = $full not found in $file"
    exit 1
  fi
  mv "$work/src/$folder/$file.new" "$work/src/$folder/$file"
}

# Slot buffers of the allocators
cp rtl/common/bvx_pkg.sv rtl/ingress/bvx_ibm_pkg.sv rtl/egress/bvx_eoq_pkg.sv "$work/src/reduced/"
reduce reduced bvx_pkg.sv ING_SLOTS 16384 1024
reduce reduced bvx_pkg.sv EGR_SLOTS 8192 512
reduce reduced bvx_ibm_pkg.sv SUBBANK_ROWS 256 64
reduce reduced bvx_eoq_pkg.sv MACRO_DEPTH 256 64

# Credit tables of two register-file rows, and 72 queues toward two adapters for the balance
mkdir -p "$work/src/table" "$work/src/credit" "$work/src/reorder"
cp rtl/common/bvx_pkg.sv "$work/src/table/"
reduce table bvx_pkg.sv NUM_FPORTS 512 16
cp rtl/common/bvx_pkg.sv "$work/src/credit/"
reduce credit bvx_pkg.sv NUM_FPORTS 512 8
reduce credit bvx_pkg.sv NUM_ADAPTERS 128 2

# Reorder window of 64 entries and 32 contexts
cp rtl/common/bvx_pkg.sv "$work/src/reorder/"
reduce reorder bvx_pkg.sv NUM_ADAPTERS 128 16
reduce reorder bvx_pkg.sv REORDER_WINDOW 1024 64

# List every task of every proof
tasks=()
for proof in $proofs; do
  listed=$(sby --dumptasks "$work/src/$proof.sby")
  if [ -z "$listed" ]; then
    echo "formal: $proof.sby names no task"
    exit 1
  fi
  for task in $listed; do
    tasks+=("$proof $task")
  done
done
echo "formal: ${#tasks[@]} tasks, $jobs at a time"

# Run one task and print its status and time
run_task() {
  local proof=$1 task=$2 start=$SECONDS status
  (cd "$work/src" && sby -f "$proof.sby" -d "$work/${proof}_$task" "$task" > "$work/${proof}_$task.log" 2>&1) || true
  status=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$work/${proof}_$task.log" | tail -n 1)
  echo "formal: $proof $task ${status:-ERROR} in $((SECONDS - start)) s"
}
export -f run_task
export work

start=$SECONDS
printf '%s\n' "${tasks[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_task $0 $1' | tee "$work/results.txt"

# Count only PASS, so that a failure, an error or a time-out fails the target
passed=$(grep -c " PASS in " "$work/results.txt" || true)
failed=$(( ${#tasks[@]} - passed ))
echo "formal: done in $((SECONDS - start)) s"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
