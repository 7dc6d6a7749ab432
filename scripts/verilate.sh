#!/usr/bin/env bash
# Once a model is linked, its objects, archives and precompiled headers are removed, because
# they take hundreds of MB a model and a rebuild verilates anew.
set -u
verilator "$@" || exit

folder=obj_dir
arguments=("$@")
for ((i = 0; i + 1 < ${#arguments[@]}; i++)); do
  [ "${arguments[i]}" = --Mdir ] && folder=${arguments[i + 1]}
done
rm -f "$folder"/*.o "$folder"/*.a "$folder"/*.gch "$folder"/*.gch.sum
