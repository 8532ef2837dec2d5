# =============================================================================
# tb.mk : top-level Verilator harness and top-level tests
# =============================================================================

TB_DIR      := dv/tb
TB_SRC      := $(wildcard $(TB_DIR)/*.cpp)
TB_HDR      := $(wildcard $(TB_DIR)/*.h)
TB_RTL      := $(shell grep -v '^+' rtl/qld.f)
TB_JOBS     ?= 2
TB_TRACE    ?= 0
TB_PUBLIC   := $(TB_DIR)/tb_public.vlt
TB_DEPS     := $(TB_SRC) $(TB_HDR) $(TB_RTL) rtl/qld.f $(TB_PUBLIC) model/qld_model.h $(OBJ)/libqldmodel.a \
               $(FORMAL_SVA) dv/formal/qld_prop.svh

# The optimization level goes only in OPT_*, because one in -CFLAGS comes last
# on every compile line and would override them. The run-once code of the
# __Slow files is compiled at -O0, which takes a fifth of the time of -O2.
# Output groups are turned off, so that a mutant copy recompiles only the
# files that its change touches and takes the rest from the compiler cache.
TB_VFLAGS   := --cc --exe --build -j $(TB_JOBS) --output-groups 0 --threads 1 --top-module qld_top \
               --assert --x-assign unique --x-initial unique -Wno-fatal \
               -CFLAGS "-std=c++17 -I$(CURDIR)/model -I$(CURDIR)/$(TB_DIR)" \
               --MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2"
ifeq ($(TB_TRACE),1)
TB_VFLAGS   += --trace-fst
endif

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
# $(1) executable, $(2) the words Z NUM_CTX MSG_W NUM_QUEUES MAX_ROWS
define tb_verilate
	@mkdir -p $(1).vl
	$(VERILATOR) $(TB_VFLAGS) $(TB_PUBLIC) -f rtl/qld.f -Idv/formal $(FORMAL_SVA) \
	  -GZ=$(word 1,$(2)) -GNUM_CTX=$(word 2,$(2)) -GMSG_W=$(word 3,$(2)) \
	  -GNUM_QUEUES=$(word 4,$(2)) -GMAX_ROWS=$(word 5,$(2)) \
	  -CFLAGS "-DQLD_Z=$(word 1,$(2)) -DQLD_NUM_CTX=$(word 2,$(2)) -DQLD_MSG_W=$(word 3,$(2))" \
	  -CFLAGS "-DQLD_NUM_QUEUES=$(word 4,$(2)) -DQLD_MAX_ROWS=$(word 5,$(2))" \
	  --Mdir $(1).vl -o $(abspath $(1)) $(abspath $(TB_SRC)) $(abspath $(OBJ)/libqldmodel.a)
endef

.PHONY: sim

sim: $(OBJ)/qld_sim

$(OBJ)/qld_sim: $(TB_DEPS)
	$(call tb_verilate,$@,$(BUILD_default))

# $(OBJ)/cfg_<Z>_<NUM_CTX>_<MSG_W>_<NUM_QUEUES>_<MAX_ROWS>/qld_sim
$(OBJ)/cfg_%/qld_sim: $(TB_DEPS)
	$(call tb_verilate,$@,$(subst _, ,$*))

# Executable of a named build of builds.mk
tb_empty    :=
tb_space    := $(tb_empty) $(tb_empty)
tb_sim       = $(OBJ)/cfg_$(subst $(tb_space),_,$(strip $(BUILD_$(1))))/qld_sim

TB_SIM_Z64    := $(call tb_sim,z64)
TB_SIM_Z64C3  := $(call tb_sim,z64c3)
TB_SIM_Z64C4  := $(call tb_sim,z64c4)
TB_SIM_Z128   := $(call tb_sim,z128)
TB_SIM_LAYOUT := $(call tb_sim,layout)
TB_SIM_LAYOUT_ROWS4 := $(call tb_sim,layout_rows4)

# -----------------------------------------------------------------------------
# Top-level tests
# -----------------------------------------------------------------------------
# Each test names its executable in TOP_BIN_<name> and its options in
# TOP_ARGS_<name>. The team's run is cut from 400 to 60 frames for CI.
TOP_NAMES   :=

# default build
TOP_NAMES   += team
TOP_BIN_team         := $(OBJ)/qld_sim
TOP_ARGS_team        := --code r889.qct --sense hard --rber 4e-3 --queues 16 --weights 8,8,4,4,1x12 \
                        --frames 60 --seed 7

TOP_NAMES   += random
TOP_BIN_random       := $(OBJ)/qld_sim
TOP_ARGS_random      := --code r889.qct --rber 5e-3 --queues 6 --weights 4,3,2,1,1,1 --latency-queues 5 \
                        --tables 4 --bp 0.3 --bp-burst 24 --gap 0.2 --frames 40 --seed 11

TOP_NAMES   += error-free
TOP_BIN_error-free   := $(OBJ)/qld_sim
TOP_ARGS_error-free  := --code r889.qct --error-free --full-out --queues 4 --frames 16 --seed 3

TOP_NAMES   += edge
TOP_BIN_edge         := $(OBJ)/qld_sim
TOP_ARGS_edge        := --code t_edge.qct --rber 5e-3 --queues 4 --full-out --bp 0.2 --frames 24 --seed 43

TOP_NAMES   += saturated
TOP_BIN_saturated    := $(OBJ)/qld_sim
TOP_ARGS_saturated   := --code r889.qct --llr 7,7,7,7,-8,-8,-8,-8 --rber 6.5e-3 --iter-cap 12 \
                        --queues 4 --frames 12 --seed 5

TOP_NAMES   += short-mix
TOP_BIN_short-mix    := $(OBJ)/qld_sim
TOP_ARGS_short-mix   := --code r889.qct --code2 s1632.qct --rber 5e-3 --queues 4 --full-out --bp 0.2 \
                        --frames 32 --seed 13

TOP_NAMES   += rotate3
TOP_BIN_rotate3      := $(OBJ)/qld_sim
TOP_ARGS_rotate3     := --code r889.qct --rber 2e-2 --iter-cap 40 --queues 3 --frames 3 --seed 19

TOP_NAMES   += rotate4
TOP_BIN_rotate4      := $(OBJ)/qld_sim
TOP_ARGS_rotate4     := --code r889.qct --rber 2e-2 --iter-cap 40 --queues 4 --latency-queues 3 \
                        --frames 4 --seed 23

TOP_NAMES   += regs
TOP_BIN_regs         := $(OBJ)/qld_sim
TOP_ARGS_regs        := --code r889.qct --code2 s1632.qct --reg-checks --full-out --queues 2 \
                        --frames 4 --seed 29

TOP_NAMES   += bad-desc
TOP_BIN_bad-desc     := $(OBJ)/qld_sim
TOP_ARGS_bad-desc    := --code r889.qct --bad-desc 0.3 --disabled-queue 3 --queues 4 --frames 24 \
                        --seed 31

TOP_NAMES   += soft
TOP_BIN_soft         := $(OBJ)/qld_sim
TOP_ARGS_soft        := --code r889.qct --sense mix --llr 7,7,7,7,-8,-8,-8,-8 --tables 3 --rber 8e-3 \
                        --queues 4 --bp 0.2 --gap 0.1 --frames 24 --seed 37

# build z64
TOP_NAMES   += z64-two-ctx
TOP_BIN_z64-two-ctx  := $(TB_SIM_Z64)
TOP_ARGS_z64-two-ctx := --code r889_z64.qct --rber 2e-2 --iter-cap 60 --queues 2 --latency-queues 1 \
                        --frames 2 --seed 41

TOP_NAMES   += z64-random
TOP_BIN_z64-random   := $(TB_SIM_Z64)
TOP_ARGS_z64-random  := --code r889_z64.qct --code2 t_edge_z64.qct --rber 4e-3 --queues 4 \
                        --latency-queues 3 --tables 3 --bp 0.3 --bp-burst 16 --gap 0.2 --frames 48 \
                        --seed 47

TOP_NAMES   += z64-reset
TOP_BIN_z64-reset    := $(TB_SIM_Z64)
TOP_ARGS_z64-reset   := --code r889_z64.qct --rber 4e-3 --queues 4 --bp 0.3 --gap 0.2 \
                        --reset-at 6000,6001,15000 --frames 40 --seed 59

TOP_NAMES   += z64-error-free
TOP_BIN_z64-error-free  := $(TB_SIM_Z64)
TOP_ARGS_z64-error-free := --code r889_z64.qct --error-free --full-out --queues 4 --bp 0.2 --frames 16 \
                           --seed 79

# Two latency queues and two bulk queues, all kept full, on two contexts
TOP_NAMES   += latency-admit
TOP_BIN_latency-admit   := $(TB_SIM_Z64)
TOP_ARGS_latency-admit  := --code r889_z64.qct --rber 5e-3 --queues 4 --latency-queues 0,1 \
                           --queue-jobs 24,24,16,16 --gap 0.05 --frames 80 --seed 71

TOP_NAMES   += fullqueue
TOP_BIN_fullqueue       := $(TB_SIM_Z64)
TOP_ARGS_fullqueue      := --code r889_z64.qct --rber 4e-3 --queues 4 --full-queue 2 --frames 48 \
                           --seed 73

# -----------------------------------------------------------------------------
# Contract cases: soft sensing, sense faults, aborts, bad descriptors, periphery
# -----------------------------------------------------------------------------
TOP_NAMES   += z64-soft
TOP_BIN_z64-soft        := $(TB_SIM_Z64)
TOP_ARGS_z64-soft       := --code r889_z64.qct --code2 t_edge_z64.qct --sense mix --tables 4 \
                           --rber 8e-3 --queues 4 --latency-queues 3 --bp 0.2 --gap 0.1 --frames 32 \
                           --seed 151

TOP_NAMES   += z64-soft-sat
TOP_BIN_z64-soft-sat    := $(TB_SIM_Z64)
TOP_ARGS_z64-soft-sat   := --code r889_z64.qct --sense mix --llr 7,6,4,2,-8,-7,-5,-3 --rber 1.2e-2 \
                           --iter-cap 12 --queues 4 --latency-queues 3 --frames 16 --seed 157

TOP_NAMES   += z64-stall
TOP_BIN_z64-stall       := $(TB_SIM_Z64)
TOP_ARGS_z64-stall      := --code r889_z64.qct --sense mix --tables 2 --rber 1.2e-2 --iter-cap 40 \
                           --stall-passes 3 --queues 4 --latency-queues 3 --frames 16 --seed 163

TOP_NAMES   += z64-llr-rewrite
TOP_BIN_z64-llr-rewrite := $(TB_SIM_Z64)
TOP_ARGS_z64-llr-rewrite := --code r889_z64.qct --sense mix --tables 2 --rber 6e-3 --llr-rewrite 8 \
                            --queues 4 --latency-queues 3 --gap 0.3 --frames 32 --seed 197

TOP_NAMES   += z64-sense-faults
TOP_BIN_z64-sense-faults := $(TB_SIM_Z64)
TOP_ARGS_z64-sense-faults := --code r889_z64.qct --sense mix --rber 4e-3 --queues 4 \
                             --latency-queues 3 --sense-faults all --fault-rate 0.3 \
                             --load-timeout 2000 --stale 0.2 --retry --bp 0.2 --gap 0.1 \
                             --frames 48 --seed 167 --watchdog 30000

# a latency hard job whose chased load fails on a wrong plane field
TOP_NAMES   += z64-sense-chase
TOP_BIN_z64-sense-chase  := $(TB_SIM_Z64)
TOP_ARGS_z64-sense-chase := --code r889_z64.qct --sense mix --rber 4e-3 --queues 4 \
                            --latency-queues 3 --sense-faults all --fault-rate 0.3 \
                            --load-timeout 2000 --stale 0.2 --retry --bp 0.2 --gap 0.1 \
                            --frames 48 --seed 4 --watchdog 30000

TOP_NAMES   += z64-reset-stale
TOP_BIN_z64-reset-stale := $(TB_SIM_Z64)
TOP_ARGS_z64-reset-stale := --code r889_z64.qct --sense mix --rber 4e-3 --queues 4 --latency-queues 3 \
                            --reset-at 4000,9000 --stale-after-reset 4 --stale 0.2 --gap 0.1 \
                            --frames 32 --seed 173

TOP_NAMES   += z64-abort
TOP_BIN_z64-abort       := $(TB_SIM_Z64)
TOP_ARGS_z64-abort      := --code r889_z64.qct --rber 5e-3 --iter-cap 20 --queues 4 --latency-queues 3 \
                           --aborts 40 --abort-gap 400:2000 --bp 0.4 --bp-burst 300 --gap 0.1 \
                           --retry --frames 120 --seed 179

# a context's load after an abort must take a new generation
TOP_NAMES   += z64-abort-gen
TOP_BIN_z64-abort-gen   := $(TB_SIM_Z64)
TOP_ARGS_z64-abort-gen  := --code r889_z64.qct --rber 5e-3 --iter-cap 20 --queues 4 --latency-queues 3 \
                           --aborts 30 --abort-gap 500:2500 --bp 0.4 --bp-burst 300 --gap 0.1 \
                           --retry --frames 100 --seed 176

TOP_NAMES   += z64-bad-desc
TOP_BIN_z64-bad-desc    := $(TB_SIM_Z64)
TOP_ARGS_z64-bad-desc   := --code r889_z64.qct --rber 4e-3 --queues 4 --bad-desc 0.2 --disabled-queue 2 \
                           --bad-queue 4 --bp 0.2 --frames 32 --seed 181

TOP_NAMES   += z64-periphery
TOP_BIN_z64-periphery   := $(TB_SIM_Z64)
TOP_ARGS_z64-periphery  := --code r889_z64.qct --code2 t_edge_z64.qct --periphery --code-churn 4 \
                           --bad-queue 2 --rber 4e-3 --queues 4 --latency-queues 3 --frames 64 \
                           --seed 191

TOP_NAMES   += z64c3-abort
TOP_BIN_z64c3-abort     := $(TB_SIM_Z64C3)
TOP_ARGS_z64c3-abort    := --code r889_z64.qct --code2 s1632_z64.qct --sense mix --rber 5e-3 \
                           --iter-cap 20 --queues 5 --latency-queues 4 --aborts 40 \
                           --abort-gap 400:2000 --bp 0.4 --bp-burst 300 --gap 0.1 --retry \
                           --frames 120 --seed 183

# latency bound with bulk soft jobs loading and correcting
TOP_NAMES   += z64c3-latency-soft
TOP_BIN_z64c3-latency-soft  := $(TB_SIM_Z64C3)
TOP_ARGS_z64c3-latency-soft := --code r889_z64.qct --queues 3 --latency-queues 2 --queue-jobs 6,8,20 \
                               --queue-sense 3,2,0 --queue-rber 2e-2,7.5e-3,4e-3 --queue-cap 60,60,20 \
                               --latency-gap 200:2500 --bucket-rate 128 --bucket-depth 4096 \
                               --latency-target --perf --assert-targets --name soft-ci --seed 199

# Latency jobs submitted from 4 cycles before to 12 cycles after the status
# beat of the latency job before, so the reserved context changes hands at
# once. Queue 2 ends UNCORRECTABLE with a status beat alone and queue 3
# corrects, and the two take turns. Bulk queue 0 runs SOFT3 jobs to the cap of
# 60 and queue 1 SOFT1 jobs that correct and reload.
TOP_NAMES   += z64c3-latency-loop
TOP_BIN_z64c3-latency-loop  := $(TB_SIM_Z64C3)
TOP_ARGS_z64c3-latency-loop := --code r889_z64.qct --queues 4 --latency-queues 2,3 \
                               --queue-jobs 6,240,240,240 --queue-sense 3,1,0,0 \
                               --queue-rber 2.6e-2,4e-3,2e-2,1e-3 --queue-cap 60,60,3,20 \
                               --latency-loop -4:12 --bucket-rate 256 --bucket-depth 4096 \
                               --latency-target --perf --assert-targets --name loop-ci --seed 251

# build z64c3
TOP_NAMES   += z64c3-random
TOP_BIN_z64c3-random    := $(TB_SIM_Z64C3)
TOP_ARGS_z64c3-random   := --code r889_z64.qct --code2 s1632_z64.qct --rber 4e-3 --queues 7 \
                           --weights 4,4,2,2,1,1,1 --latency-queues 6 --tables 3 --bp 0.3 --bp-burst 16 \
                           --gap 0.2 --frames 56 --seed 61

# build layout
TOP_NAMES   += layout
TOP_BIN_layout          := $(TB_SIM_LAYOUT)
TOP_ARGS_layout         := --code l824_z16.qct --rber 1e-2 --queues 4 --latency-queues 3 --full-out \
                           --bp 0.2 --gap 0.1 --frames 200 --seed 67

# build layout_rows4, the MAX_ROWS of the qld_cnu layout
TOP_NAMES   += layout-rows4
TOP_BIN_layout-rows4    := $(TB_SIM_LAYOUT_ROWS4)
TOP_ARGS_layout-rows4   := --code l420_z16.qct --sense mix --rber 2e-2 --queues 4 --latency-queues 3 \
                           --full-out --bp 0.2 --gap 0.1 --frames 48 --seed 241

# build z128
TOP_NAMES   += z128-edge
TOP_BIN_z128-edge       := $(TB_SIM_Z128)
TOP_ARGS_z128-edge      := --code t_edge_z128.qct --rber 5e-3 --queues 8 --full-out --bp 0.2 \
                           --frames 96 --seed 83

TOP_NAMES   += z128-random
TOP_BIN_z128-random  := $(TB_SIM_Z128)
TOP_ARGS_z128-random := --code r889_z128.qct --code2 s1632_z128.qct --rber 5e-3 --queues 16 \
                        --latency-queues 15 --tables 2 --bp 0.2 --gap 0.1 --frames 64 --seed 53

# codes at the full limits, default build
TOP_NAMES   += lanes
TOP_BIN_lanes        := $(OBJ)/qld_sim
TOP_ARGS_lanes       := --code t_lanes.qct --rber 3e-2 --queues 2 --full-out --frames 4 --seed 151

TOP_NAMES   += weights
TOP_BIN_weights      := $(OBJ)/qld_sim
TOP_ARGS_weights     := --code t_weights.qct --rber 4e-2 --queues 2 --full-out --frames 4 --seed 157

TOP_NAMES   += r95
TOP_BIN_r95          := $(OBJ)/qld_sim
TOP_ARGS_r95         := --code r95.qct --rber 1e-3 --queues 2 --full-out --frames 3 --seed 163

TOP_NAMES   += limits
TOP_BIN_limits       := $(OBJ)/qld_sim
TOP_ARGS_limits      := --code t_limits.qct --rber 1e-4 --iter-cap 8 --queues 2 --full-out --frames 3 \
                        --seed 167

# Holds 0 and 4 in flight together, switching both ways between contexts
TOP_NAMES   += hold-mix
TOP_BIN_hold-mix     := $(OBJ)/qld_sim
TOP_ARGS_hold-mix    := --code r889.qct --code2 t_weights.qct --rber 5e-3 --iter-cap 12 --queues 4 \
                        --full-out --bp 0.2 --frames 16 --seed 173

# codes at the full limits, build z64
TOP_NAMES   += z64-lanes
TOP_BIN_z64-lanes    := $(TB_SIM_Z64)
TOP_ARGS_z64-lanes   := --code t_lanes_z64.qct --rber 3.5e-2 --queues 2 --full-out --frames 12 --seed 179

TOP_NAMES   += z64-weights
TOP_BIN_z64-weights  := $(TB_SIM_Z64)
TOP_ARGS_z64-weights := --code t_weights_z64.qct --rber 4e-2 --queues 2 --full-out --frames 12 --seed 181

TOP_NAMES   += z64-r95
TOP_BIN_z64-r95      := $(TB_SIM_Z64)
TOP_ARGS_z64-r95     := --code r95_z64.qct --rber 2.5e-3 --queues 2 --full-out --frames 8 --seed 191

TOP_NAMES   += z64-limits
TOP_BIN_z64-limits   := $(TB_SIM_Z64)
TOP_ARGS_z64-limits  := --code t_limits_z64.qct --rber 3e-4 --iter-cap 8 --queues 2 --full-out --frames 8 \
                        --seed 193

TOP_NAMES   += z64-hold-mix
TOP_BIN_z64-hold-mix  := $(TB_SIM_Z64)
TOP_ARGS_z64-hold-mix := --code t_limits_z64.qct --code2 t_lanes_z64.qct --rber 2e-3 --iter-cap 12 \
                         --queues 4 --latency-queues 3 --full-out --bp 0.2 --reg-checks --frames 32 \
                         --seed 197

# -----------------------------------------------------------------------------
# Targets of the requirements
# -----------------------------------------------------------------------------
# Each scenario prints "target <name>(<scenario>): measured X, target Y, met or
# missed". A functional error fails the rule, and so does a miss unless
# dv/tests/known_misses.txt lists the scenario and the measure with a figure
# that the miss stays within, in which case the figures are still printed and
# marked KNOWN. Run them with make -k so that every scenario reports.
TARGET_NAMES :=

# issue rate: several contexts busy, one alone, one beside a load, one beside
# a context held by output back-pressure
TARGET_NAMES += util-multi
TARGET_BIN_util-multi   := $(OBJ)/qld_sim
TARGET_ARGS_util-multi  := --code r889.qct --rber 1e-2 --iter-cap 30 --queues 6 --frames 24 --perf \
                           --name multi --seed 101

TARGET_NAMES += util-one
TARGET_BIN_util-one     := $(OBJ)/qld_sim
TARGET_ARGS_util-one    := --code r889.qct --rber 2e-2 --iter-cap 60 --queues 1 --frames 1 \
                           --exact-charge --name one --seed 103

TARGET_NAMES += util-load
TARGET_BIN_util-load    := $(OBJ)/qld_sim
TARGET_ARGS_util-load   := --code r889.qct --queues 2 --queue-jobs 1,6 --queue-rber 2e-2,4e-3 \
                           --queue-cap 60,20 --queue-gap 0,0.9 --perf --name beside-load --seed 107

TARGET_NAMES += util-output
TARGET_BIN_util-output  := $(OBJ)/qld_sim
TARGET_ARGS_util-output := --code r889.qct --queues 2 --queue-jobs 1,4 --queue-rber 2e-2,4e-3 \
                           --queue-cap 60,20 --bp 0.9 --bp-burst 2000 --perf --name beside-output \
                           --seed 109

# Fair share, the team's run in full with the reserve cleared. The weight-1
# queues miss by arithmetic, so they are reported, and the weight-4 and
# weight-8 queues are asserted.
TARGET_NAMES += share-team
TARGET_BIN_share-team   := $(OBJ)/qld_sim
TARGET_ARGS_share-team  := --code r889.qct --sense hard --rber 4e-3 --queues 16 --weights 8,8,4,4,1x12 \
                           --frames 400 --reserve 0 --share-window 20000 \
                           --share-min-weight 4 --name team

# The team's weights with every queue kept backlogged. The job counts follow
# the weights, so all sixteen queues keep descriptors waiting for most of the
# run, where the 25 frames a queue of make target-share-team leave the heavier
# queues empty first.
TARGET_NAMES += share-team-backlog
TARGET_BIN_share-team-backlog  := $(OBJ)/qld_sim
TARGET_ARGS_share-team-backlog := --code r889.qct --sense hard --rber 4e-3 --queues 16 \
                                  --weights 8,8,4,4,1x12 --queue-jobs 56,56,28,28,6x12 --reserve 0 \
                                  --share-window 20000 --share-min-weight 4 --name team-backlog

# Fewer backlogged queues than bulk contexts: 3:1 and 1:1
TARGET_NAMES += share-two
TARGET_BIN_share-two    := $(OBJ)/qld_sim
TARGET_ARGS_share-two   := --code r889.qct --rber 4e-3 --queues 2 --weights 3,1 --queue-jobs 150,50 \
                           --share-window 20000 --name two-queues

TARGET_NAMES += share-even
TARGET_BIN_share-even   := $(OBJ)/qld_sim
TARGET_ARGS_share-even  := --code r889.qct --rber 4e-3 --queues 2 --weights 1,1 --queue-jobs 96,96 \
                           --share-window 20000 --name even

# 4:2:1:1 with the reserve set and its latency queue idle, so four queues
# share three bulk contexts
TARGET_NAMES += share-four
TARGET_BIN_share-four   := $(OBJ)/qld_sim
TARGET_ARGS_share-four  := --code r889.qct --rber 4e-3 --queues 5 --weights 4,2,1,1,1 \
                           --latency-queues 4 --queue-jobs 128,64,32,32,0 --reserve 1 \
                           --share-window 20000 --name four-queues

TARGET_NAMES += share-binary
TARGET_BIN_share-binary  := $(OBJ)/qld_sim
TARGET_ARGS_share-binary := --code r889.qct --rber 4e-3 --queues 4 --weights 8,4,2,1 \
                            --queue-jobs 160,80,40,20 --share-window 20000 --name binary

# 4:2:1:1 and 8:4:2:1 with the reserve cleared, one bulk context a queue
TARGET_NAMES += share-four-open
TARGET_BIN_share-four-open   := $(OBJ)/qld_sim
TARGET_ARGS_share-four-open  := --code r889.qct --rber 4e-3 --queues 4 --weights 4,2,1,1 \
                                --queue-jobs 128,64,32,32 --reserve 0 --share-window 20000 \
                                --name four-open

TARGET_NAMES += share-binary-open
TARGET_BIN_share-binary-open  := $(OBJ)/qld_sim
TARGET_ARGS_share-binary-open := --code r889.qct --rber 4e-3 --queues 4 --weights 8,4,2,1 \
                                 --queue-jobs 160,80,40,20 --reserve 0 --share-window 20000 \
                                 --name binary-open

# 8:4:2:1 with the reserve set on three contexts, so two bulk contexts. Every
# job must complete, and the shares are reported.
TARGET_NAMES += share-binary-c3
TARGET_BIN_share-binary-c3  := $(TB_SIM_Z64C3)
TARGET_ARGS_share-binary-c3 := --code r889_z64.qct --rber 4e-3 --queues 5 --weights 8,4,2,1,1 \
                               --latency-queues 4 --queue-jobs 160,80,40,20,0 --reserve 1 \
                               --share-window 20000 --share-report --name binary-c3

# Weights 4,4,4,4 and twelve of 1 with the reserve cleared. Every job must
# complete, and the shares and the longest absence per queue are reported.
TARGET_NAMES += share-team-flat
TARGET_BIN_share-team-flat  := $(OBJ)/qld_sim
TARGET_ARGS_share-team-flat := --code r889.qct --sense hard --rber 4e-3 --queues 16 \
                               --weights 4,4,4,4,1x12 --frames 400 --reserve 0 \
                               --share-window 20000 --share-report --name team-flat

# 3:1 with each job submitted 100 cycles after the status beat of the one
# before, so both queues empty at every job end
TARGET_NAMES += share-closed
TARGET_BIN_share-closed     := $(OBJ)/qld_sim
TARGET_ARGS_share-closed    := --code r889.qct --rber 4e-3 --queues 2 --weights 3,1 --queue-jobs 150,50 \
                               --closed-loop 100 --reserve 0 --share-window 20000 --name closed

# 4:2:1:1 on three bulk contexts with a code of 120 slots a pass, below the
# 126 slots that back-to-back held passes need for 90% issue. The issue rate
# is asserted in every window, and the held passes and shares are reported.
TARGET_NAMES += share-short
TARGET_BIN_share-short      := $(OBJ)/qld_sim
TARGET_ARGS_share-short     := --code r867.qct --rber 4e-3 --queues 5 --weights 4,2,1,1,1 \
                               --latency-queues 4 --queue-jobs 128,64,32,32,0 --reserve 1 \
                               --share-window 20000 --share-report --name short

# 4:2:1:1 on three bulk contexts with SOFT3 and SOFT2 jobs that run to the
# cap of 60 iterations, 61 passes each. Reported only, because a queue that
# takes turns is owed less than one such job a window.
TARGET_NAMES += share-soft
TARGET_BIN_share-soft       := $(OBJ)/qld_sim
TARGET_ARGS_share-soft      := --code r889.qct --queues 5 --weights 4,2,1,1,1 --latency-queues 4 \
                               --queue-jobs 16,8,4,4,0 --queue-sense 3,2,3,2,0 \
                               --queue-rber 2.6e-2,2e-2,2.6e-2,2e-2,4e-3 --queue-cap 60x5 --reserve 1 \
                               --share-window 20000 --share-report --name soft

# A latency queue of weight 2 kept backlogged beside bulk queues at 4:2:1 on
# three bulk contexts. Its slots in every window must stay within the
# bucket's refill, depth and one job of debt, and the bulk queues are
# measured for share among themselves.
LATENCY_STREAM_ARGS := --code r889.qct --rber 4e-3 --queues 4 --weights 4,2,1,2 --latency-queues 3 \
                       --queue-jobs 128,64,32,40 --reserve 1 --bucket-rate 32 --share-window 20000 \
                       --share-classes bulk

TARGET_NAMES += share-latency-stream
TARGET_BIN_share-latency-stream  := $(OBJ)/qld_sim
TARGET_ARGS_share-latency-stream := $(LATENCY_STREAM_ARGS) --bucket-depth 288 --name latency-stream

# The same with BUCKET_DEPTH of one pass
TARGET_NAMES += share-latency-shallow
TARGET_BIN_share-latency-shallow  := $(OBJ)/qld_sim
TARGET_ARGS_share-latency-shallow := $(LATENCY_STREAM_ARGS) --bucket-depth 144 --name latency-shallow

# Queue 1 made latency class and back, and the latency queue 4 made bulk,
# each while the queue holds jobs. Windows with a change are not measured.
# The CI test also programs SHARE_LIMIT and SHARE_GRACE away from reset.
TARGET_NAMES += share-class-change
TARGET_BIN_share-class-change  := $(OBJ)/qld_sim
TARGET_ARGS_share-class-change := --code r889.qct --rber 4e-3 --queues 5 --weights 4,2,1,1,1 \
                                  --latency-queues 4 --queue-jobs 96,48,48,24,24 --reserve 1 \
                                  --bucket-rate 64 --bucket-depth 1024 \
                                  --class-change 30000:1:2:latency --class-change 60000:4:1:bulk \
                                  --class-change 90000:1:3:bulk --share-window 20000 --share-report \
                                  --name class-change

# latency bound: every bulk context on capped 60-iteration jobs, one bulk
# queue correcting and reloading, latency jobs released at random phases
TARGET_NAMES += latency-hard
TARGET_BIN_latency-hard  := $(OBJ)/qld_sim
TARGET_ARGS_latency-hard := --code r889.qct --queues 4 --latency-queues 3 --queue-jobs 16,16,24,50 \
                            --queue-rber 2e-2,2e-2,7.5e-3,4e-3 --queue-cap 60,60,60,20 \
                            --latency-gap 200:2500 --latency-phase 7 --bucket-rate 128 \
                            --bucket-depth 4096 --latency-target --perf --name hard-bulk --seed 127

# the same with the bulk queues on soft reads that run to the cap
TARGET_NAMES += latency-soft
TARGET_BIN_latency-soft  := $(OBJ)/qld_sim
TARGET_ARGS_latency-soft := --code r889.qct --queues 4 --latency-queues 3 --queue-jobs 16,16,24,50 \
                            --queue-sense 3,3,2,0 --queue-rber 2.6e-2,2.6e-2,2e-2,4e-3 \
                            --queue-cap 60,60,60,20 --latency-gap 200:2500 --latency-phase 7 \
                            --bucket-rate 128 --bucket-depth 4096 --latency-target --perf \
                            --name soft-bulk --seed 131

# Both latency scenarios with BUCKET_DEPTH of one pass of the latency code.
# Each latency job is released once BUCKET_LEVEL shows a pass, and then runs
# every pass into debt.
TARGET_NAMES += latency-hard-shallow
TARGET_BIN_latency-hard-shallow  := $(OBJ)/qld_sim
TARGET_ARGS_latency-hard-shallow := --code r889.qct --queues 4 --latency-queues 3 \
                                    --queue-jobs 16,16,24,50 --queue-rber 2e-2,2e-2,7.5e-3,4e-3 \
                                    --queue-cap 60,60,60,20 --latency-gap 200:2500 --latency-phase 7 \
                                    --bucket-rate 128 --bucket-depth 144 --latency-tokens \
                                    --latency-target --perf --name hard-shallow --seed 127

TARGET_NAMES += latency-soft-shallow
TARGET_BIN_latency-soft-shallow  := $(OBJ)/qld_sim
TARGET_ARGS_latency-soft-shallow := --code r889.qct --queues 4 --latency-queues 3 \
                                    --queue-jobs 16,16,24,50 --queue-sense 3,3,2,0 \
                                    --queue-rber 2.6e-2,2.6e-2,2e-2,4e-3 --queue-cap 60,60,60,20 \
                                    --latency-gap 200:2500 --latency-phase 7 --bucket-rate 128 \
                                    --bucket-depth 144 --latency-tokens --latency-target --perf \
                                    --name soft-shallow --seed 131

# A bank-S restore started just before a latency admission. Three bulk
# contexts take turns on capped 60-iteration jobs, so a context switch, and
# with it a drain and a restore, runs at nearly every bulk pass boundary. Bulk
# passes restart when a latency job's last pass ends, a fixed time before its
# status beat, so releasing the next latency job a fixed gap plus 8 x k cycles
# (mod 144) after that beat steps its admission across every phase of a bulk
# pass. Some of those admissions land just after a restore has started, with
# the restore still running at the boundary where the latency pass 0 goes
# first. The bucket refills one slot a cycle, so it never runs dry and only
# the restore can hold the latency job back.
TARGET_NAMES += latency-restore
TARGET_BIN_latency-restore  := $(OBJ)/qld_sim
TARGET_ARGS_latency-restore := --code r889.qct --queues 4 --latency-queues 3 --queue-jobs 2,2,2,36 \
                               --queue-rber 2e-2,2e-2,2e-2,4e-3 --queue-cap 60,60,60,20 \
                               --latency-gap 600:600 --latency-sweep 8:144 --bucket-rate 256 \
                               --bucket-depth 4096 --latency-tokens --latency-target --perf \
                               --name restore --seed 211

# The CI loop case at full size, with offsets from 16 cycles ahead of the
# status beat to 160 after it and three bulk contexts, two of them on SOFT3
# jobs run to the cap of 60
TARGET_NAMES += latency-loop
TARGET_BIN_latency-loop  := $(OBJ)/qld_sim
TARGET_ARGS_latency-loop := --code r889.qct --queues 5 --latency-queues 3,4 \
                            --queue-jobs 4,4,180,177,177 --queue-sense 3,3,1,0,0 \
                            --queue-rber 2.6e-2,2.6e-2,4e-3,2e-2,1e-3 --queue-cap 60,60,60,3,20 \
                            --latency-loop -16:160 --bucket-rate 256 --bucket-depth 4096 \
                            --latency-target --perf --name loop --seed 257

# The reserve cleared under four bulk SOFT3 jobs at cap 60, so a bulk job
# takes the highest context, then set again. SCHED_STATUS must rise once that
# job ends, no bulk job may be admitted there after the set, and a latency job
# submitted once the status bit shows must meet the bound.
TARGET_NAMES += latency-toggle
TARGET_BIN_latency-toggle  := $(OBJ)/qld_sim
TARGET_ARGS_latency-toggle := --code r889.qct --queues 5 --latency-queues 4 --queue-jobs 3,3,3,3,6 \
                              --queue-sense 3,3,3,3,0 --queue-rber 2.6e-2x4,4e-3 \
                              --queue-cap 60,60,60,60,20 --reserve-toggle 3000 \
                              --latency-gap 200:2500 --bucket-rate 128 --bucket-depth 4096 \
                              --latency-tokens --latency-target --perf --name toggle --seed 223

# CI-sized versions of the target scenarios on the z64c3 build
TOP_PENDING  :=

TOP_NAMES    += util
TOP_BIN_util         := $(TB_SIM_Z64C3)
TOP_ARGS_util        := --code r889_z64.qct --rber 1e-2 --iter-cap 30 --queues 4 --frames 16 --perf \
                        --name ci --seed 131

# Fair share on two bulk contexts, asserted. Queues outnumber the bulk
# contexts in the first, so whole jobs set the error there.
TOP_NAMES    += share
TOP_BIN_share        := $(TB_SIM_Z64C3)
TOP_ARGS_share       := --code r889_z64.qct --rber 4e-3 --queues 4 --weights 4,2,1,1 \
                        --queue-jobs 64,32,16,16 --share-window 20000 --assert-targets --name ci \
                        --seed 137

TOP_NAMES    += share-two
TOP_BIN_share-two    := $(TB_SIM_Z64C3)
TOP_ARGS_share-two   := --code r889_z64.qct --rber 4e-3 --queues 2 --weights 3,1 --queue-jobs 72,24 \
                        --share-window 20000 --assert-targets --name ci-two --seed 173

TOP_NAMES    += share-even
TOP_BIN_share-even   := $(TB_SIM_Z64C3)
TOP_ARGS_share-even  := --code r889_z64.qct --rber 4e-3 --queues 2 --weights 1,1 --queue-jobs 48,48 \
                        --share-window 20000 --assert-targets --name ci-even --seed 173

# Four contexts: 4:2:1:1 and 8:4:2:1 with the reserve cleared, 4:2:1:1 with
# the reserve set and its latency queue idle
TOP_NAMES    += share-four-open
TOP_BIN_share-four-open    := $(TB_SIM_Z64C4)
TOP_ARGS_share-four-open   := --code r889_z64.qct --rber 4e-3 --queues 4 --weights 4,2,1,1 \
                              --queue-jobs 64,32,16,16 --reserve 0 --share-window 20000 \
                              --assert-targets --name ci-four-open --seed 137

TOP_NAMES    += share-binary-open
TOP_BIN_share-binary-open  := $(TB_SIM_Z64C4)
TOP_ARGS_share-binary-open := --code r889_z64.qct --rber 4e-3 --queues 4 --weights 8,4,2,1 \
                              --queue-jobs 96,48,24,12 --reserve 0 --share-window 20000 \
                              --assert-targets --name ci-binary-open --seed 139

TOP_NAMES    += share-four-reserve
TOP_BIN_share-four-reserve  := $(TB_SIM_Z64C4)
TOP_ARGS_share-four-reserve := --code r889_z64.qct --rber 4e-3 --queues 5 --weights 4,2,1,1,1 \
                               --latency-queues 4 --queue-jobs 64,32,16,16,0 --reserve 1 \
                               --share-window 20000 --assert-targets --name ci-four-reserve \
                               --seed 137

# 8:4:2:1 with the reserve set and its latency queue idle, so four queues
# share three bulk contexts, as in make target-share-binary
TOP_NAMES    += share-binary-reserve
TOP_BIN_share-binary-reserve  := $(TB_SIM_Z64C4)
TOP_ARGS_share-binary-reserve := --code r889_z64.qct --rber 4e-3 --queues 5 --weights 8,4,2,1,1 \
                                 --latency-queues 4 --queue-jobs 96,48,24,12,0 --reserve 1 \
                                 --share-window 20000 --assert-targets --name ci-binary-reserve \
                                 --seed 139

# The team's weights with the reserve cleared. The weight-1 queues miss by
# arithmetic, so they are reported, and the weight-4 and weight-8 queues are
# asserted.
TOP_NAMES    += share-team
TOP_BIN_share-team   := $(TB_SIM_Z64C4)
TOP_ARGS_share-team  := --code r889_z64.qct --sense hard --rber 4e-3 --queues 16 \
                        --weights 8,8,4,4,1x12 --frames 240 --reserve 0 --share-window 20000 \
                        --share-min-weight 4 --assert-targets --name ci-team --seed 7

# The scenarios of make target-share-binary-c3 to target-share-class-change
# at CI size. Those whose shares are only reported still assert that every job
# completes bit-exact, the credit identity and the issue rate in every window.
TOP_NAMES    += share-binary-c3
TOP_BIN_share-binary-c3  := $(TB_SIM_Z64C3)
TOP_ARGS_share-binary-c3 := --code r889_z64.qct --rber 4e-3 --queues 5 --weights 8,4,2,1,1 \
                            --latency-queues 4 --queue-jobs 96,48,24,12,0 --reserve 1 \
                            --share-window 20000 --share-report --assert-targets \
                            --name ci-binary-c3 --seed 139

TOP_NAMES    += share-team-flat
TOP_BIN_share-team-flat  := $(TB_SIM_Z64C4)
TOP_ARGS_share-team-flat := --code r889_z64.qct --sense hard --rber 4e-3 --queues 16 \
                            --weights 4,4,4,4,1x12 --frames 240 --reserve 0 --share-window 20000 \
                            --share-report --assert-targets --name ci-team-flat --seed 7

TOP_NAMES    += share-closed
TOP_BIN_share-closed     := $(TB_SIM_Z64C4)
TOP_ARGS_share-closed    := --code r889_z64.qct --rber 4e-3 --queues 2 --weights 3,1 --queue-jobs 72,24 \
                            --closed-loop 100 --reserve 0 --share-window 20000 --assert-targets \
                            --name ci-closed --seed 173

TOP_NAMES    += share-short
TOP_BIN_share-short      := $(TB_SIM_Z64C4)
TOP_ARGS_share-short     := --code r867_z64.qct --rber 4e-3 --queues 5 --weights 4,2,1,1,1 \
                            --latency-queues 4 --queue-jobs 64,32,16,16,0 --reserve 1 \
                            --share-window 20000 --share-report --assert-targets --name ci-short \
                            --seed 137

TOP_NAMES    += share-soft
TOP_BIN_share-soft       := $(TB_SIM_Z64C4)
TOP_ARGS_share-soft      := --code r889_z64.qct --queues 5 --weights 4,2,1,1,1 --latency-queues 4 \
                            --queue-jobs 8,4,2,2,0 --queue-sense 3,2,3,2,0 \
                            --queue-rber 2.6e-2,2e-2,2.6e-2,2e-2,4e-3 --queue-cap 60x5 --reserve 1 \
                            --share-window 20000 --share-report --assert-targets --name ci-soft \
                            --seed 229

TOP_NAMES    += share-latency-stream
TOP_BIN_share-latency-stream  := $(TB_SIM_Z64C4)
TOP_ARGS_share-latency-stream := --code r889_z64.qct --rber 4e-3 --queues 4 --weights 4,2,1,2 \
                                 --latency-queues 3 --queue-jobs 64,32,16,24 --reserve 1 \
                                 --bucket-rate 32 --bucket-depth 288 --share-window 20000 \
                                 --share-classes bulk --assert-targets --name ci-latency-stream \
                                 --seed 233

# Two contexts with the reserve cleared beside a latency queue kept
# backlogged, which holds one of them, so the bulk queues share the other
TOP_NAMES    += share-latency-open
TOP_BIN_share-latency-open  := $(TB_SIM_Z64)
TOP_ARGS_share-latency-open := --code r889_z64.qct --rber 4e-3 --queues 3 --weights 3,1,1 \
                               --latency-queues 2 --queue-jobs 72,24,40 --reserve 0 \
                               --bucket-rate 32 --bucket-depth 4096 --share-window 20000 \
                               --share-classes bulk --wait-bound --assert-targets \
                               --name ci-latency-open --seed 241

TOP_NAMES    += share-class-change
TOP_BIN_share-class-change  := $(TB_SIM_Z64C4)
TOP_ARGS_share-class-change := --code r889_z64.qct --rber 4e-3 --queues 5 --weights 4,2,1,1,1 \
                               --latency-queues 4 --queue-jobs 96,48,48,24,24 --reserve 1 \
                               --bucket-rate 64 --bucket-depth 1024 \
                               --class-change 10000:1:2:latency --class-change 30000:4:1:bulk \
                               --class-change 50000:1:3:bulk --share-limit 2048,1024 \
                               --share-grace 4096 --share-window 20000 --share-report \
                               --assert-targets --name ci-class-change --seed 239

# The reserve cleared and set again under four bulk SOFT3 jobs at cap 60, as
# in make target-latency-toggle
TOP_NAMES    += latency-toggle
TOP_BIN_latency-toggle  := $(TB_SIM_Z64C4)
TOP_ARGS_latency-toggle := --code r889_z64.qct --queues 5 --latency-queues 4 --queue-jobs 2,2,2,2,4 \
                           --queue-sense 3,3,3,3,0 --queue-rber 2.6e-2x4,4e-3 \
                           --queue-cap 60,60,60,60,20 --reserve-toggle 3000 --latency-gap 200:2500 \
                           --bucket-rate 128 --bucket-depth 4096 --latency-tokens --latency-target \
                           --perf --assert-targets --name ci-toggle --seed 223

# Admission waits. Every head must be admitted within the bound of its class
# (--wait-bound), and a held queue joins heavy traffic late. The runs end once
# the held queues finish, and a head that is never admitted fails the bound
# after about 80 admissions of other queues.
WAIT_JOBS := --code r889_z64.qct --sense hard --rber 4e-3 --iter-cap 12 \
             --llr 6,6,6,6,-6,-6,-6,-6 --offset 1 --limit 15 --wait-bound

TOP_NAMES    += wait-light
TOP_BIN_wait-light       := $(TB_SIM_Z64C4)
TOP_ARGS_wait-light      := $(WAIT_JOBS) --queues 6 --weights 1,8,8,8,8,1 --latency-queues 5 \
                            --bucket-depth 1064 --bucket-rate 64 --queue-jobs 1,90,90,90,90,200 \
                            --keep-waiting 0,1,1,1,1,1 --hold 0:20000 --max-cycles 700000 \
                            --seed 301

TOP_NAMES    += wait-credit
TOP_BIN_wait-credit      := $(TB_SIM_Z64C4)
TOP_ARGS_wait-credit     := $(WAIT_JOBS) --queues 4 --weights 1,4,4,4 --share-limit 0,1280 \
                            --queue-jobs 4,110,110,110 --keep-waiting 2,2,2,2 --hold 0:1000 \
                            --max-cycles 500000 --seed 303

TOP_NAMES    += wait-abort
TOP_BIN_wait-abort       := $(TB_SIM_Z64C4)
TOP_ARGS_wait-abort      := $(WAIT_JOBS) --queues 4 --weights 1,4,4,4 --queue-jobs 3,110,110,110 \
                            --keep-waiting 0,2,2,2 --hold 0:5000 --wait-abort 0:disable \
                            --max-cycles 500000 --seed 307

TOP_NAMES    += wait-desc
TOP_BIN_wait-desc        := $(TB_SIM_Z64C4)
TOP_ARGS_wait-desc       := $(WAIT_JOBS) --queues 4 --weights 1,4,4,4 --queue-jobs 1,110,110,110 \
                            --keep-waiting 0,2,2,2 --hold 0:5000 --wait-disabled 0 \
                            --max-cycles 500000 --seed 311

TOP_NAMES    += wait-latency
TOP_BIN_wait-latency     := $(TB_SIM_Z64C4)
TOP_ARGS_wait-latency    := $(WAIT_JOBS) --queues 4 --weights 1,1,1,8 --latency-queues 2,3 \
                            --bucket-depth 5000 --bucket-rate 128 --queue-jobs 60,0,1,60 \
                            --keep-waiting 2,0,0,2 --hold 2:5000 --max-cycles 200000 --seed 313

TOP_NAMES    += wait-open
TOP_BIN_wait-open        := $(TB_SIM_Z64C4)
TOP_ARGS_wait-open       := $(WAIT_JOBS) --queues 4 --weights 1,1,1,8 --latency-queues 3 --reserve 0 \
                            --bucket-depth 5000 --bucket-rate 256 --queue-jobs 60,60,60,1 \
                            --keep-waiting 2,2,2,0 --hold 3:3000 --max-cycles 200000 --seed 317

TOP_NAMES    += wait-open-abort
TOP_BIN_wait-open-abort  := $(TB_SIM_Z64C4)
TOP_ARGS_wait-open-abort := $(WAIT_JOBS) --queues 4 --weights 1,1,1,8 --latency-queues 3 --reserve 0 \
                            --bucket-depth 5000 --bucket-rate 256 --queue-jobs 60,60,60,3 \
                            --keep-waiting 2,2,2,0 --hold 3:3000 --wait-abort 3 --max-cycles 200000 \
                            --seed 331

# BUCKET_DEPTH written again with the depth it holds, at BUCKET_RATE 0
TOP_NAMES    += bucket-refill
TOP_BIN_bucket-refill    := $(TB_SIM_Z64C4)
TOP_ARGS_bucket-refill   := --code r889_z64.qct --sense hard --rber 4e-3 --iter-cap 12 \
                            --llr 6,6,6,6,-6,-6,-6,-6 --offset 1 --limit 15 --queues 3 \
                            --latency-queues 2 --bucket-depth 2000 --bucket-rate 0 \
                            --queue-jobs 12,12,3 --keep-waiting 1,1,0 --bucket-refills 3 --seed 337

# Chased latency loads: a 2,000-cycle pause in mid-pass, a latency job
# arriving while two bulk contexts alternate through bank S, and latency
# segments interleaved with a bulk load
TOP_NAMES    += chase-pause
TOP_BIN_chase-pause     := $(TB_SIM_Z64C3)
TOP_ARGS_chase-pause    := --code r889_z64.qct --queues 3 --latency-queues 2 --queue-jobs 4,4,6 \
                           --queue-rber 2e-2,2e-2,4e-3 --queue-cap 60,60,20 --latency-gap 300:1500 \
                           --latency-pause 48:2000 --bucket-rate 128 --bucket-depth 4096 \
                           --assert-targets --name pause --seed 157

# Twelve latency loads paused for 500 cycles in mid-pass. Each latency job is
# released after a bulk pass start, so bulk contexts decode through the
# pauses and the 90% issue target applies there.
TOP_NAMES    += chase-pause-short
TOP_BIN_chase-pause-short  := $(TB_SIM_Z64C3)
TOP_ARGS_chase-pause-short := --code r889_z64.qct --queues 3 --latency-queues 2 --queue-jobs 4,4,12 \
                              --queue-rber 2e-2,2e-2,1e-3 --queue-cap 60,60,20 --latency-gap 100:400 \
                              --latency-phase 7 --latency-pause 48:500 --bucket-rate 128 \
                              --bucket-depth 4096 --perf --assert-targets --name pause-short --seed 157

TOP_NAMES    += latency-boundary
TOP_BIN_latency-boundary  := $(TB_SIM_Z64C3)
TOP_ARGS_latency-boundary := --code r889_z64.qct --queues 3 --latency-queues 2 --queue-jobs 2,2,12 \
                             --queue-rber 2e-2,2e-2,4e-3 --queue-cap 60,60,20 --latency-gap 200:2500 \
                             --bucket-rate 128 --bucket-depth 4096 --latency-boundary \
                             --latency-target --assert-targets --name boundary --seed 163

TOP_NAMES    += latency-interleave
TOP_BIN_latency-interleave  := $(TB_SIM_Z64C3)
TOP_ARGS_latency-interleave := --code r889_z64.qct --queues 3 --latency-queues 2 \
                               --queue-jobs 2,24,12 --queue-rber 2e-2,1e-3,4e-3 --queue-cap 60,20,20 \
                               --queue-gap 0,0.5,0 --latency-gap 100:1200 --latency-interleave \
                               --bucket-rate 128 --bucket-depth 4096 --perf --assert-targets \
                               --name interleave --seed 167

TOP_NAMES    += latency
TOP_BIN_latency      := $(TB_SIM_Z64C3)
TOP_ARGS_latency     := --code r889_z64.qct --queues 3 --latency-queues 2 --queue-jobs 6,8,20 \
                        --queue-rber 2e-2,7.5e-3,4e-3 --queue-cap 60,60,20 --latency-gap 200:2500 \
                        --bucket-rate 128 --bucket-depth 4096 --latency-target --perf \
                        --assert-targets --name ci --seed 139

# The latency bound with BUCKET_DEPTH of one pass
TOP_NAMES    += latency-shallow
TOP_BIN_latency-shallow  := $(TB_SIM_Z64C3)
TOP_ARGS_latency-shallow := --code r889_z64.qct --queues 3 --latency-queues 2 --queue-jobs 6,8,20 \
                            --queue-rber 2e-2,7.5e-3,4e-3 --queue-cap 60,60,20 --latency-gap 200:2500 \
                            --bucket-rate 128 --bucket-depth 144 --latency-tokens --latency-target \
                            --perf --assert-targets --name ci-shallow --seed 139

# A bank-S restore started just before a latency admission, as in make
# target-latency-restore but with two bulk contexts alternating, so a restore
# runs at every bulk pass boundary. The latency releases step 8 cycles at a
# time across a 144-slot bulk pass, and the bucket never runs dry.
TOP_NAMES    += latency-restore
TOP_BIN_latency-restore  := $(TB_SIM_Z64C3)
TOP_ARGS_latency-restore := --code r889_z64.qct --queues 3 --latency-queues 2 --queue-jobs 3,3,36 \
                            --queue-rber 2e-2,2e-2,4e-3 --queue-cap 60,60,20 --latency-gap 600:600 \
                            --latency-sweep 8:144 --bucket-rate 256 --bucket-depth 4096 \
                            --latency-tokens --latency-target --perf --assert-targets \
                            --name ci-restore --seed 211

# The token bucket rewritten under latency and bulk traffic. The depth is
# lowered below the level and raised, and the rate is set to 0 twice and
# raised again by a rate write alone, so the bucket refills from where the
# latency jobs left it.
TOP_NAMES    += latency-bucket-change
TOP_BIN_latency-bucket-change  := $(TB_SIM_Z64C3)
TOP_ARGS_latency-bucket-change := --code r889_z64.qct --queues 3 --latency-queues 2 \
                                  --queue-jobs 6,8,24 --queue-rber 2e-2,7.5e-3,4e-3 \
                                  --queue-cap 60,60,12 --bucket-rate 64 --bucket-depth 288 \
                                  --latency-tokens --bucket-change 12000:256:144:latency \
                                  --bucket-change 24000:0:432:latency --bucket-change 36000:96:- \
                                  --bucket-change 48000:-:1024:latency \
                                  --bucket-change 60000:0:-:latency --bucket-change 70000:32:- \
                                  --latency-target --assert-targets --name bucket-change \
                                  --seed 241

# The interleave case with SOFT3 bulk loads
TOP_NAMES    += latency-interleave-soft
TOP_BIN_latency-interleave-soft  := $(TB_SIM_Z64C3)
TOP_ARGS_latency-interleave-soft := --code r889_z64.qct --queues 3 --latency-queues 2 \
                                    --queue-jobs 2,24,12 --queue-sense 0,3,0 \
                                    --queue-rber 2e-2,1e-3,4e-3 --queue-cap 60,20,20 \
                                    --latency-gap 100:1200 --latency-interleave --bucket-rate 128 \
                                    --bucket-depth 4096 --perf --assert-targets \
                                    --name interleave-soft --seed 167

# Frame seeds of the fair-share scenarios. Each runs TARGET_SEEDS seeds, the
# first one given and then steps of 1,000, TARGET_JOBS at a time, and each seed
# is held to the figure of dv/tests/known_misses.txt. The other scenarios carry
# their seed in their options. The lists are expanded only in the recipe of a
# target rule, so other make runs start no shell for them.
TARGET_SEEDS ?= 4
TARGET_JOBS ?= 1
share_seeds  = $(strip $(if $(shell [ "$(TARGET_SEEDS)" -ge 1 ] 2> /dev/null && echo ok),\
                 $(shell seq $(1) 1000 $$(( $(1) + 1000 * ($(TARGET_SEEDS) - 1) ))),\
                 $(error TARGET_SEEDS must be a whole number of at least 1, not '$(TARGET_SEEDS)')))

TARGET_SEEDS_share-team             = $(call share_seeds,7)
TARGET_SEEDS_share-team-backlog     = $(call share_seeds,7)
TARGET_SEEDS_share-two              = $(call share_seeds,113)
TARGET_SEEDS_share-even             = $(call share_seeds,113)
TARGET_SEEDS_share-four             = $(call share_seeds,149)
TARGET_SEEDS_share-binary           = $(call share_seeds,151)
TARGET_SEEDS_share-four-open        = $(call share_seeds,149)
TARGET_SEEDS_share-binary-open      = $(call share_seeds,151)
TARGET_SEEDS_share-binary-c3        = $(call share_seeds,151)
TARGET_SEEDS_share-team-flat        = $(call share_seeds,7)
TARGET_SEEDS_share-closed           = $(call share_seeds,113)
TARGET_SEEDS_share-short            = $(call share_seeds,149)
TARGET_SEEDS_share-soft             = $(call share_seeds,131)
TARGET_SEEDS_share-latency-stream   = $(call share_seeds,233)
TARGET_SEEDS_share-latency-shallow  = $(call share_seeds,233)
TARGET_SEEDS_share-class-change     = $(call share_seeds,239)

define target_rule
.PHONY: target-$(1)
target-$(1): $$(TARGET_BIN_$(1))
	OBJ=$(OBJ) TARGET_JOBS=$(TARGET_JOBS) bash dv/run_target.sh target-$(1) '$$(TARGET_SEEDS_$(1))' $$(TARGET_BIN_$(1)) \
	  $$(TARGET_ARGS_$(1)) --assert-targets +verilator+rand+reset+2
endef

$(foreach name,$(TARGET_NAMES),$(eval $(call target_rule,$(name))))

.PHONY: target-util target-share target-latency

target-util: $(addprefix target-,$(filter util-%,$(TARGET_NAMES)))
target-share: $(addprefix target-,$(filter share-%,$(TARGET_NAMES)))
target-latency: $(addprefix target-,$(filter latency-%,$(TARGET_NAMES)))

TARGET_TESTS += target-util target-share target-latency

# The harness status is written beside the make test log, because make returns
# 2 for any failed recipe and a known miss must be told from a functional error.
# SEED given on the make command line replaces the seed of the test's options,
# for runs outside make test.
define top_rule
.PHONY: top-$(1)
top-$(1): $$(TOP_BIN_$(1))
	@mkdir -p $(OBJ)/test_logs
	$$(TOP_BIN_$(1)) $$(TOP_ARGS_$(1)) $(if $(filter command line,$(origin SEED)),--seed $(SEED)) +verilator+rand+reset+2 \
	  $$(call cover_file,top-$(1)); \
	  status=$$$$?; echo $$$$status > $(OBJ)/test_logs/top-$(1).exit; exit $$$$status
endef

$(foreach name,$(TOP_NAMES) $(TOP_PENDING),$(eval $(call top_rule,$(name))))

TOP_TESTS   += $(addprefix top-,$(TOP_NAMES))

# Every executable the top-level tests use, for building them in parallel. The
# default build takes longest, so make -j starts it first.
.PHONY: sim-all

sim-all: $(OBJ)/qld_sim $(filter-out $(OBJ)/qld_sim,$(sort $(foreach name,$(TOP_NAMES),$(TOP_BIN_$(name)))))
