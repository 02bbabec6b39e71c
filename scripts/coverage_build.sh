#!/usr/bin/env bash
# Builds one coverage test binary from Verilator's options.
#   coverage_build.sh CACHE JOBS MAKE_ARGS VERILATOR_ARGS...
# VERILATOR_ARGS must hold -Mdir and --top-module and not --build. The objects
# of the model and of Verilator's runtime are kept in CACHE under a hash of the
# C++ that Verilator wrote, and a later build that writes the same C++ (the same
# design with another harness) copies them instead of compiling them again.
set -euo pipefail
shopt -s nullglob

cache=$1
jobs=$2
make_args=$3
shift 3

mdir=""
top=""
previous=""
for argument in "$@"; do
  case $previous in
    -Mdir) mdir=$argument ;;
    --top-module) top=$argument ;;
  esac
  previous=$argument
done
if [[ -z $mdir || -z $top ]]; then
  echo "coverage_build.sh: -Mdir and --top-module are required" >&2
  exit 1
fi
prefix=V$top

"$@"

cd "$mdir"
mapfile -t generated < <(ls "$prefix".cpp "$prefix".h "$prefix"__*.cpp "$prefix"__*.h "$prefix"_*.cpp "$prefix"_*.h \
  "${prefix}_classes.mk" 2> /dev/null | sort -u)
key=$( (verilator --version; echo "$make_args"; printf '%s\n' "${generated[@]}"; cat "${generated[@]}") \
  | sha1sum | cut -c1-20)
stored=$cache/$key

# Reused precompiled headers must be newer than the sources Verilator just
# wrote, and reused objects newer than both, or make compiles them again. Only
# the copied files are touched, so that the harness objects of an earlier build
# stay older than a changed harness.
if [[ -d $stored ]]; then
  for kind in gch o; do
    for path in "$stored"/*."$kind"; do
      cp "$path" .
      touch "$(basename "$path")"
    done
  done
  echo "coverage_build.sh: model objects reused from $stored"
fi

# shellcheck disable=SC2086
make -f "$prefix.mk" -j "$jobs" $make_args

if [[ ! -d $stored ]]; then
  mkdir -p "$cache"
  staging=$(mktemp -d "$cache/.new.XXXXXX")
  # A small model has no precompiled headers
  cp "$prefix"*.o verilated*.o "$prefix"*.gch "$staging"/
  mv -T "$staging" "$stored" 2> /dev/null || rm -rf "$staging"
fi
