# Test registration. Each unit lists its tests in dv/tb/<unit>/tests.mk:
#
#   TESTS          += fifo_flop
#   fifo_flop_TOP   := tb_yf_fifo
#   fifo_flop_FILES := rtl/common/common.f rtl/sim_macros.f dv/tb/common/tb_yf_fifo.sv
#   fifo_flop_ARGS  := -GDEPTH=8 -GWIDTH=16 +seed=1
#   fifo_flop_GEN   := python3 dv/model/make_vectors.py --out $$TEST_DIR   (optional)
#   fifo_flop_VERILATOR := -Wno-WIDTHEXPAND   (optional, with a comment giving the reason)
#   fifo_flop_THREADS   := 4   (optional, for a simulator run that would not fit the time limit on one)
#   fifo_flop_TIMEOUT   := 900   (optional, seconds, with a comment giving the reason)
#
# FILES are sources and .f lists, with paths from the repository root.
# dv/tb/common is always on the include path. ARGS words that start with +
# are plusargs of the run, and the rest (-G, -D) go to the build. GEN runs
# from the repository root before both simulators, with TEST_DIR set to the
# test's build folder build/test/<name>/, and the testbench receives that
# folder as +test_dir=<path>. Each simulator runs in build/test/<name>/<sim>/.
# THREADS is the thread count of the simulator's run, one if it is not set.
# Verilator runs on one thread, because its threads wait by spinning and a
# threaded run stalled on the loaded machine.
# A test passes when its run exits with 0 and prints "YF_TB PASS" within its
# time limit of wall clock: TIMEOUT where it is set and larger than
# TEST_TIMEOUT (600 s), TEST_TIMEOUT otherwise. Builds have TEST_TIMEOUT.
# make test-<name> runs one test in both simulators, sim-<name> and
# verilator-<name> in one of them.
#
# Tests known to fail are listed, each with its reason and the checks that it
# fails, in the section "Failing tests" of doc/known_issues.rst. They still run.
# A run that failed on those checks alone is reported as KNOWN on its own line
# without failing make test, and any other failure fails. Tests that share
# their top, build options and files share one Verilator build.

TESTS :=
include $(sort $(wildcard dv/tb/*/tests.mk dv/top/tests.mk))

# Unit builds compiled without C++ optimization (the name of a build is that of its first
# test). Their tests run for a few seconds in all, so the build and the runs together take less
# CPU time than with optimization.
VERILATOR_QUICK_BUILDS := cond_arith ctx_restart fft_fwd_wide fft_inv_width16 fft_round_trip \
  host_cmd_exec_lanes2 host_regs host_regs_lanes4 integ_random kf_isa_memory lane_frame_w32 \
  loop_disc sched_burst timebase_window

# Unit builds whose tests take more CPU time than the build itself, compiled at -O1 instead of
# -Og. At -Og, acq_search took 13.8 CPU-s to build and 118.5 to run against 21.3 and 89.7 at -O1.
VERILATOR_SPEED_BUILDS := acq_engine_gold acq_search kf_filter_accuracy kf_filter_interleave

# Builds compiled a second time with a profile of their first test (VERILATOR_PROFILE_CYCLES
# cycles of it). The two-lane top-level model serves about fifty runs, which then take about half
# the CPU time, for about 250 CPU-s more in its build.
VERILATOR_PROFILE_BUILDS := top_one_channel
VERILATOR_PROFILE_CYCLES := 300000
