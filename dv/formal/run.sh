#!/usr/bin/env bash
# Run the formal property sets

set -u
build=$(realpath -m "$1")
jobs=${2:-4}
limit=${3:-300}
cd "$(dirname "$0")"
mkdir -p "$build"

# Name each set, its SymbiYosys file and its tasks
lemmas="$(echo reserve_step_{1..8}) reserve_honoured"
sets=(
  "match-small|match_core|prove_small cover_small"
  "match-full|match_core|prove_full cover_full"
  "quota|llr_quota|quota_p0 quota_p1 quota_p2 quota_p3 quota_p4 quota_p5 quota_p6 quota_p7 quota_cover"
  "reserve-apply|llr_quota|$lemmas reserve_prove reserve_cover"
  "reserve-quiescent|llr_quota|$lemmas reserve_quiescent_prove"
  "load|llr_load|load_prove load_cover"
  "conserve|llr|conserve_prove conserve_cover"
  "ring|ladder_admit|ring_prove ring_cover"
)

# Keep only the sets named in FORMAL_SETS, when it is given
if [ -n "${FORMAL_SETS:-}" ]; then
  kept=()
  for set in "${sets[@]}"; do
    [[ " $FORMAL_SETS " == *" ${set%%|*} "* ]] && kept+=("$set")
  done
  [ ${#kept[@]} -gt 0 ] || { echo "formal: no set named in FORMAL_SETS=$FORMAL_SETS"; exit 1; }
  sets=("${kept[@]}")
fi

# Run one task and report it as it ends. The limit is CPU time per process, so that a
# loaded machine does not time out a task that would pass alone, and eight times the limit
# in wall time stops a task that waits.
run_task() {
  local file=$1 task=$2 build=$3 limit=$4
  local dir=$build/${file}_$task start=$SECONDS result
  ( ulimit -t "$limit"; timeout $((8 * limit)) sby -f -d "$dir" "$file.sby" "$task" ) \
    > "$build/${file}_$task.log" 2>&1
  case $? in
    0) result=PASS ;;
    124 | 152) result=TIMEOUT ;;
    *) result=$(cut -d' ' -f1 "$dir/status" 2> /dev/null || echo ERROR) ;;
  esac
  echo "$result" > "$build/${file}_$task.result"
  echo "formal: $file $task $result ($((SECONDS - start)) s)"
}
export -f run_task

# Start every task once, a few at a time. The reserve sets share their lemma tasks.
command -v sby > /dev/null || { echo "formal: sby not found"; exit 1; }
for set in "${sets[@]}"; do
  IFS='|' read -r name file tasks <<< "$set"
  for task in $tasks; do
    rm -f "$build/${file}_$task.result"
    echo "$file $task"
  done
done | awk '!seen[$0]++' | xargs -P "$jobs" -L 1 bash -c 'run_task "$0" "$1" "'"$build"'" "'"$limit"'"'

# Report one line per set
failed=0
for set in "${sets[@]}"; do
  IFS='|' read -r name file tasks <<< "$set"
  verdict=PASS
  detail=
  for task in $tasks; do
    result=$(cat "$build/${file}_$task.result" 2> /dev/null || echo ERROR)
    detail="$detail $task=$result"
    [ "$result" = PASS ] || verdict=FAIL
  done
  [ "$verdict" = PASS ] || failed=1
  echo "formal $name: $verdict ($(echo $detail))"
done
exit $failed
