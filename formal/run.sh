#!/usr/bin/env bash
# every task of every formal/*.sby, FORMAL_JOBS at a time; any result but PASS fails
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=${FORMAL_BUILD:-$root/build/formal}
jobs=${FORMAL_JOBS:-2}
limit=${FORMAL_TIMEOUT:-5400}

for tool in sby yosys yosys-smtbmc yices-smt2 bitwuzla yosys-abc timeout; do
  command -v "$tool" > /dev/null || { echo "formal: missing tool $tool"; exit 1; }
done
mkdir -p "$out"

proofs=()
for file in "$root"/formal/*.sby; do
  name=$(basename "$file" .sby)
  tasks=$(sby --dumptasks "$file") || { echo "formal: cannot read $file"; exit 1; }
  [ -n "$tasks" ] || { echo "formal: $file has no tasks"; exit 1; }
  for task in $tasks; do
    proofs+=("$name:$task")
  done
done
[ ${#proofs[@]} -gt 0 ] || { echo "formal: no proofs found"; exit 1; }
all_proofs=("${proofs[@]}")

# the proofs of formal/long.txt run only in the long set (make formal-long), every other proof
# only in the default set (make formal, in CI)
set_name=${FORMAL_SET:-default}
long=$(sed -e 's/#.*//' "$root/formal/long.txt" | awk 'NF { print $1 }')
for entry in $long; do
  printf '%s\n' "${proofs[@]}" | grep -qx "$entry" || { echo "formal: $entry of formal/long.txt is no proof"; exit 1; }
done
chosen=()
for proof in "${proofs[@]}"; do
  if printf '%s\n' $long | grep -qx "$proof"; then
    [ "$set_name" = long ] && chosen+=("$proof")
  else
    [ "$set_name" = default ] && chosen+=("$proof")
  fi
done
case "$set_name" in
  default) for entry in $long; do echo "formal: $entry is not in this set, it runs in make formal-long (formal/long.txt)"; done ;;
  long) ;;
  *) echo "formal: unknown FORMAL_SET $set_name"; exit 1 ;;
esac
proofs=("${chosen[@]}")
[ ${#proofs[@]} -gt 0 ] || { echo "formal: no proofs in set $set_name"; exit 1; }

# longest first, by processor time in the last measured run, so that no runner is left with a
# long proof alone at the end of the step. The rest start in file order, and the table below
# keeps file order
longest=(
  cpt_tag_pend:bank0
  cpt_tag_pend:bank4
  cpt_tag_wait:trackers
  cpt_tag_pend:grant
  cpt_desc_ready:read_texture
  cpt_desc_ready:ready
  cpt_data_line:cover
  cpt_fill:prove
  cpt_probe:prove
  cpt_probe:progress
  cpt_data_line:prove
  cpt_tag_wait:bound
  cpt_tag_pend:bank0_cover
  cpt_tag_hit:bank4
  cpt_tag_hit:bank0
  cpt_desc:prove
)
ordered=()
for entry in "${longest[@]}"; do
  printf '%s\n' "${all_proofs[@]}" | grep -qx "$entry" || { echo "formal: $entry of the run order is no proof"; exit 1; }
  printf '%s\n' "${proofs[@]}" | grep -qx "$entry" && ordered+=("$entry")
done
for proof in "${proofs[@]}"; do
  printf '%s\n' "${longest[@]}" | grep -qx "$proof" || ordered+=("$proof")
done
[ ${#ordered[@]} -eq ${#proofs[@]} ] || { echo "formal: run order lost a proof"; exit 1; }

run_proof() {
  local name=$1 task=$2
  local dir=$out/${name}_$task
  local start=$SECONDS
  rm -f "$dir.rc" "$dir.time"
  (cd "$root/formal" && timeout "$limit" sby -f -d "$dir" "$name.sby" "$task" > "$dir.log" 2>&1)
  echo $? > "$dir.rc"
  echo $((SECONDS - start)) > "$dir.time"
}

begin=$SECONDS

for proof in "${ordered[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_proof "${proof%%:*}" "${proof#*:}" &
done
wait

option() {
  # a later line of the same option overrides an earlier one, as in sby
  awk -v section="$2" -v key="$3" '
    /^\[/ { inside = ($0 == "[" section "]"); next }
    inside && key == "" && NF { print; exit }
    inside && $1 == key { value = $2 }
    END { if (key != "") print value }' <<< "$1"
}

status=0
printf '%-24s %-8s %6s  %-16s %s\n' proof result time engine depth
for proof in "${proofs[@]}"; do
  name=${proof%%:*}
  task=${proof#*:}
  dir=$out/${name}_$task
  config=$(sby --dumpcfg "$root/formal/$name.sby" "$task")
  mode=$(option "$config" options mode)
  depth=$(option "$config" options depth)
  engine=$(option "$config" engines "")
  depth=${depth:-20}

  rc=$(cat "$dir.rc" 2> /dev/null || echo missing)
  if [ "$rc" = 124 ]; then
    result=TIMEOUT
  elif [ -f "$dir/status" ]; then
    result=$(awk '{ print $1; exit }' "$dir/status")
  else
    result=ERROR
  fi
  [ "$rc" = 0 ] || [ "$result" != PASS ] || result=ERROR

  case "$mode:$engine" in
    prove:abc*) bound="unbounded (pdr)" ;;
    prove:*) bound="unbounded (k-induction, k = $depth)" ;;
    bmc:*) bound="bounded, $depth cycles from reset" ;;
    cover:*) bound="covers within $depth cycles" ;;
    *) bound="unknown mode $mode" ;;
  esac

  seconds=$(cat "$dir.time" 2> /dev/null || echo '?')
  printf '%-24s %-8s %5ss  %-16s %s\n' "$name:$task" "${result:-ERROR}" "$seconds" "$engine" "$bound"
  if [ "$result" != PASS ]; then
    status=1
    echo "  log: $dir.log"
  fi
done
echo "formal: ${#proofs[@]} proofs in $((SECONDS - begin)) s of wall-clock time, $jobs at a time"
exit $status
