#!/usr/bin/env bash
# =============================================================================
# elab.sh : synthesis read of a design, plain and macro-mapped
# =============================================================================

# usage: tools/elab.sh TOP LOG_DIR SOURCE.. (file lists end in .f)
# ASAP7_MACROS names the macro shapes, declared by models in dv/macros.

set -euo pipefail

top=$1
log_dir=$2
shift 2

sources=()
for source in "$@"; do
  if [[ $source == *.f ]]; then
    sources+=(-f "$source")
  else
    sources+=("$source")
  fi
done

# The macro models only declare the shapes here: each stays a black box.
macro_options=(-D THC_ASAP7_MACROS -f "$THC_ROOT/syn/asap7_rams.f")
for model in "$THC_ROOT"/dv/macros/thc_fake*_model.sv; do
  macro_options+=(--ours "$model")
done
for macro in $ASAP7_MACROS; do
  macro_options+=(--ours "$THC_ROOT/dv/macros/$macro.sv" --blackbox "$macro")
done

mkdir -p "$log_dir"
status=0

for build in plain macros; do
  options=(--top "$top" --rules chip --no-latches)
  if [[ $build == macros ]]; then
    options+=("${macro_options[@]}")
  fi

  log=$log_dir/$top.$build.log
  if gatesyn lint "${options[@]}" "${sources[@]}" > "$log" 2>&1; then
    echo "elab $top ($build): clean"
  else
    echo "elab $top ($build): refused, see $log"
    grep -E "ERROR|Warning" "$log" || true
    status=1
  fi
done

exit $status
