#!/usr/bin/env bash
# Protocol model checks
set -u

model_dir="$(cd "$(dirname "$0")" && pwd)"
build_dir="${1:-build/model}"
threads="${KN_MODEL_THREADS:-4}"
jobs="${KN_MODEL_JOBS:-2}"
models="${KN_MODELS:-kn_protocol kn_protocol_age kn_protocol_partner kn_protocol_poison kn_pipeline kn_pipeline_partner kn_pipeline_slots kn_pipeline_partner_slots}"
mkdir -p "$build_dir"
build_dir="$(cd "$build_dir" && pwd)"

for tool in rumur cc; do
  if ! command -v "$tool" > /dev/null; then
    echo "model: $tool not found"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

# Deadlock mode of each model, and the fixes that its variants switch off
declare -A deadlock=(
  [kn_protocol]=stuck
  [kn_protocol_age]=stuck
  [kn_protocol_partner]=stuck
  [kn_protocol_poison]=stuck
  [kn_pipeline]=stuttering
  [kn_pipeline_partner]=stuttering
  [kn_pipeline_slots]=stuttering
  [kn_pipeline_partner_slots]=stuttering
)
declare -A fixes=(
  [kn_protocol]="FIX_DR1 FIX_DR2 FIX_DR3 FIX_DR4 FIX_DR7 FIX_DR9 FIX_DR12 FIX_CLAIM_VISIBLE FIX_DELETE_HOLD FIX_DELETE_CLAIM FIX_RELOOKUP FIX_KEY_COMPARE"
  [kn_protocol_age]="FIX_AGE_LOCK FIX_AGE_HANDOFF FIX_RELOOKUP"
  [kn_protocol_partner]="FIX_PARTNER_LOCK FIX_PARTNER_EARLY FIX_PARTNER_CONTEXT FIX_ONE_LOCK FIX_MARKER_CHECK FIX_MARKER_KEEP FIX_KEY_COMPARE FIX_RELOOKUP"
  [kn_protocol_poison]="FIX_POISON_PAIR FIX_RELEARN_PAIR FIX_POISON_KEEP"
  [kn_pipeline]="FIX_DR1 FIX_DR2 FIX_DR3 FIX_DR4 FIX_DR9 FIX_DR12 FIX_KEY_COMPARE"
  [kn_pipeline_partner]="FIX_PARTNER_EARLY"
  [kn_pipeline_slots]="FIX_BUCKET_HOLD"
  [kn_pipeline_partner_slots]="FIX_BUCKET_HOLD"
)

# The age-check model is the message model with age checks on and two packets. The partner
# models switch partner commands on, the message model with two packets and no errors. The
# poison model is the partner message model with poisoned flows. The slot models let inserts
# wait for their decisions in two slots beside the retire queue.
source_of() {
  case "$1" in
    kn_protocol_age)
      sed 's/^  AGE_CHECKS : false;/  AGE_CHECKS : true;/; s/^  NPKT : 3;/  NPKT : 2;/' \
        "$model_dir/kn_protocol.m"
      ;;
    kn_protocol_partner)
      sed 's/^  PARTNER : false;/  PARTNER : true;/; s/^  NPKT : 3;/  NPKT : 2;/; s/^  ERROR_BUDGET : 1;/  ERROR_BUDGET : 0;/' \
        "$model_dir/kn_protocol.m"
      ;;
    kn_protocol_poison)
      sed 's/^  PARTNER : false;/  PARTNER : true;/; s/^  POISON : false;/  POISON : true;/; s/^  FAULTS : true;/  FAULTS : false;/; s/^  NPKT : 3;/  NPKT : 2;/; s/^  ERROR_BUDGET : 1;/  ERROR_BUDGET : 0;/' \
        "$model_dir/kn_protocol.m"
      ;;
    kn_pipeline_partner)
      sed 's/^  PARTNER : false;/  PARTNER : true;/' "$model_dir/kn_pipeline.m"
      ;;
    kn_pipeline_slots)
      sed 's/^  DECISION_SLOTS : 0;/  DECISION_SLOTS : 2;/' "$model_dir/kn_pipeline.m"
      ;;
    kn_pipeline_partner_slots)
      sed 's/^  PARTNER : false;/  PARTNER : true;/; s/^  DECISION_SLOTS : 0;/  DECISION_SLOTS : 2;/' \
        "$model_dir/kn_pipeline.m"
      ;;
    *)
      cat "$model_dir/$1.m"
      ;;
  esac
}

# Write each model and each variant with one fix off into the build folder
runs=()
for model in $models; do
  if [ -z "${deadlock[$model]:-}" ]; then
    echo "model: unknown model $model"
    echo "0 passed, 1 failed"
    exit 1
  fi
  source_of "$model" > "$build_dir/$model.m"
  echo "${deadlock[$model]}" > "$build_dir/$model.mode"
  runs+=("$model")
  for fix in ${fixes[$model]}; do
    variant="${model}_no_${fix#FIX_}"
    variant="${variant,,}"
    sed "s/^\(  $fix :\) true;/\1 false;/" "$build_dir/$model.m" > "$build_dir/$variant.m"
    echo "${deadlock[$model]}" > "$build_dir/$variant.mode"
    runs+=("$variant")
  done
done

# Every derived model must differ from its source
for derived in kn_protocol_age:kn_protocol kn_protocol_partner:kn_protocol kn_protocol_poison:kn_protocol kn_pipeline_partner:kn_pipeline kn_pipeline_slots:kn_pipeline kn_pipeline_partner_slots:kn_pipeline; do
  model="${derived%%:*}"
  if [ -f "$build_dir/$model.m" ] && cmp -s "$model_dir/${derived#*:}.m" "$build_dir/$model.m"; then
    echo "model: $model was not derived"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

# Generate and compile the verifiers in parallel
echo "model: generating and compiling ${#runs[@]} verifiers"
build_one() {
  local name="$1"
  rumur --deadlock-detection "$(cat "$name.mode")" --threads "$KN_THREADS" --pack-state off \
    --output "$name.c" "$name.m" > "$name.build.log" 2>&1 \
    && cc -O2 -mcx16 -o "$name" "$name.c" -lpthread >> "$name.build.log" 2>&1 \
    || { rm -f "$name"; echo "model: $name did not build"; }
}
export -f build_one
export KN_THREADS="$threads"
(cd "$build_dir" && printf '%s\n' "${runs[@]}" | xargs -P "$jobs" -I{} bash -c 'build_one {}')

passed=0
failed=0

# Print the first violated property of a failing run
violation() {
  grep -A2 'error trace for the error' "$1" | sed -n 3p | sed 's/^[[:space:]]*//; s/^.*\.m:[0-9.-]*: //'
}

for name in "${runs[@]}"; do
  if [ ! -x "$build_dir/$name" ]; then
    echo "  FAIL $name: no verifier, see $build_dir/$name.build.log"
    failed=$((failed + 1))
    continue
  fi
  echo "model: running $name"
  start=$SECONDS
  "$build_dir/$name" > "$build_dir/$name.log" 2>&1
  status=$?
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$build_dir/$name.log" | tail -1)
  echo "    ${states:-no state count}, $((SECONDS - start)) s"

  # The full model must pass. A variant must stop with a violation.
  case "$name" in
    *_no_*)
      if [ $status -ne 0 ] && grep -q 'error trace for the error' "$build_dir/$name.log"; then
        echo "  PASS $name: $(violation "$build_dir/$name.log")"
        passed=$((passed + 1))
      else
        echo "  FAIL $name: no violation found"
        failed=$((failed + 1))
      fi
      ;;
    *)
      if [ $status -eq 0 ] && grep -q 'No error found' "$build_dir/$name.log"; then
        echo "  PASS $name"
        passed=$((passed + 1))
      else
        echo "  FAIL $name: $(violation "$build_dir/$name.log")"
        failed=$((failed + 1))
      fi
      ;;
  esac
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
