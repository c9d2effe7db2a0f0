#!/usr/bin/env bash
# Verilate and compile one testbench, from the repository root:
#   build_bench.sh [--lines | --coverage] <files.f> <top module> <object dir> [jobs]
set -u
mode=plain
case "${1:-}" in
  --lines) mode=lines; shift ;;
  --coverage) mode=coverage; shift ;;
esac
flist=$1
top=$2
obj=$3
jobs=${4:-1}

# The DFG peephole pass is slow on the scheduler pick logic and buys the simulation little
flags=(--binary --assert --timing -Wno-fatal -Wno-lint -Wno-style -O2 -fno-dfg-peephole
       --x-assign unique --x-initial unique)

# Line and branch points and covergroups for make test (--lines), and expression and toggle
# points as well for make coverage. Toggle points go to signals up to 1280 bits wide, the width
# of the PHY data ports of tmc_top (two subchannels of sixteen 40-bit UIs), so that every port
# bit of the block gets them. The testbench files get no points of their own, so expression
# coverage never evaluates a testbench condition differently from the plain build.
case $mode in
  lines) flags+=(--coverage-line --coverage-user dv/coverage_rtl.vlt) ;;
  coverage)
    flags+=(--coverage-line --coverage-expr --coverage-toggle --coverage-user
            --coverage-max-width 1280 dv/coverage_rtl.vlt)
    ;;
esac

# Code that runs once (construction, coverage set-up) compiles at -O0: at -O1 gcc takes
# minutes on the coverage set-up function of a large bench, one call per point. The full
# coverage build compiles everything at -O0, because its files are three times larger.
fast=-O1
global=-O1
[ $mode = coverage ] && fast=-O0 global=-O0

# Most unit benches run each test in about a second, so gcc at -O1 costs them more than it
# saves (on tb_prac's stimulus coroutine alone it spends four minutes), and they compile their
# model at -O0, where their tests run three to seven times slower. A bench whose tests take more
# than a tenth of its -O1 build keeps -O1.
case $top in
  tb_top | tb_timing | tb_regs | tb_refresh | tb_rob) ;;
  *) fast=-O0 ;;
esac
make_flags="OPT_FAST=$fast OPT_SLOW=-O0 OPT_GLOBAL=$global"

# One .cpp per object and ccache let a rebuild after a one-line RTL change compile only the
# generated files whose text changed. A copy of the tree in another folder finds them too,
# because the compile lines hold no absolute path of the copy.
if command -v ccache > /dev/null; then
  make_flags+=" OBJCACHE=ccache"
fi

# The top-level bench has no mutant rows and is always built whole, so its small files are
# compiled in groups instead. Every compile loads the precompiled header (130 MB for tb_top),
# which takes about a second, and most of its 200 files take far less than that to compile.
if [ "$top" = tb_top ]; then
  flags+=(--output-groups 16)
else
  flags+=(--output-groups 0)
fi

exec verilator "${flags[@]}" -j "$jobs" -f "$flist" --top-module "$top" -Mdir "$obj" -o sim \
  -MAKEFLAGS "$make_flags"
