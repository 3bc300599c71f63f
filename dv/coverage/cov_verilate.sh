#!/bin/sh
set -eu
cache=$1
verilator=$2
shift 2

# RUNTIME KIND
# The runtime is compiled with the timing scheduler or without it. Every other
# setting that reaches it (coverage, optimization level) is the same for every
# coverage build.
mdir=obj_dir
kind=plain
previous=
for arg in "$@"; do
  [ "$previous" = -Mdir ] && mdir=$arg
  [ "$arg" = --timing ] && kind=timing
  previous=$arg
done
store=$cache/$kind
mkdir -p "$mdir" "$cache"

# COPY IN
# The generated makefile makes the runtime depend on itself, so make is told
# to take the copies as they are.
old_files=
if [ -f "$store/done" ]; then
  for object in "$store"/verilated*.o; do
    cp "$object" "$mdir"/
    old_files="$old_files -MAKEFLAGS --old-file=$(basename "$object")"
  done
fi

"$verilator" "$@" $old_files

# STORE
if [ ! -f "$store/done" ]; then
  (
    flock 9
    if [ ! -f "$store/done" ]; then
      mkdir -p "$store"
      cp -p "$mdir"/verilated*.o "$store"/
      touch "$store/done"
    fi
  ) 9> "$cache/$kind.lock"
fi
