#!/usr/bin/env bash
# GCC writes a different precompiled header on every run, and ccache keys every object of a model
# on the header's bytes, so a header compiled afresh would make all of them miss. Each header
# therefore gets a checksum file of its flags, text and macros, which ccache hashes in its place
# (CCACHE_PCH_EXTSUM).
set -u -o pipefail

arguments=("$@")
output=""
header=false
preprocess=()
flags=()
for ((i = 1; i < ${#arguments[@]}; i++)); do
  argument=${arguments[i]}
  case $argument in
    -o | -MF | -MT | -MQ)
      [ "$argument" = -o ] && output=${arguments[i + 1]}
      i=$((i + 1))
      continue
      ;;
    -c | -MD | -MMD | -MP)
      continue
      ;;
    c++-header)
      header=true
      ;;
  esac
  preprocess+=("$argument")
  [[ $argument == -I* ]] || flags+=("$argument")
done

[[ $output == *.gch ]] || header=false
if $header; then
  rm -f "$output.sum"
fi
ccache "$@" || exit

# paths stay out of the checksum, so that a copy of the tree gets the same one
if $header; then
  {
    printf '%s\n' "${flags[@]}"
    "${arguments[0]}" -E -P -dD "${preprocess[@]}"
  } | sha256sum >"$output.sum.tmp" || exit
  mv "$output.sum.tmp" "$output.sum"
fi
