#!/bin/sh
set -eu
cache=$1
verilator=$2
model_opt=$3
slow_opt=$4
bench_opt=$5
shift 5

# RUNTIME KIND
# The runtime is compiled with the timing scheduler or without it. Every other
# setting that reaches it (coverage, optimization level) is the same for every
# coverage build of one kind.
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

# OPTIMIZATION
# The generated makefile puts the standard flag variable after the benches'
# own -CFLAGS, so it sets the level of the model's evaluation. The bench's C++
# takes OPT_FAST, which comes last in its rule. The initial values and
# constructors (the __Slow files) can take a level of their own only through
# the last word of their rule, the precompiled header's, which is then
# replaced by the plain header, because at -O1 the largest of them take
# minutes each.
slow_flags=
if [ "$slow_opt" != "$model_opt" ]; then
  slow_flags="'VK_PCH_I_SLOW=$slow_opt -include \$(VM_PREFIX)__pch.h'"
fi
"$verilator" "$@" $old_files -MAKEFLAGS "CFG_CXXFLAGS_STD=$model_opt" -MAKEFLAGS "OPT_FAST=$bench_opt" \
  ${slow_flags:+-MAKEFLAGS "$slow_flags"}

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
