# =============================================================================
# synth.mk : synthesis, timing and layout in the OpenROAD flow
# =============================================================================

SYN_HOME   ?= $(abspath $(OBJ))/syn
SYN_CONFIG := $(CURDIR)/syn/config.mk
SYN_CORES  ?= 4
SYN_HIER   ?= 0
SYN_ABC_AREA ?= 0
SYN_REPORT  = python3 syn/report.py $(SYN_HOME)

# Units laid out one by one at the layout build, largest first
PNR_UNITS  := qld_cnu qld_vnu qld_sched qld_intake qld_ctxmem qld_perm qld_seq qld_out \
              qld_llrmap
PNR_RUNS   := $(patsubst qld_%,pnr-%,$(PNR_UNITS))
SYN_UNIT_RUNS := $(patsubst qld_%,synth-%,$(PNR_UNITS))

# qld_cnu is laid out at MAX_ROWS 4, because at MAX_ROWS 8 it is about 72,000
# cells and its detailed route needs more memory than the machine has.
PNR_BUILD_qld_cnu ?= layout_rows4
pnr_build          = $(or $(PNR_BUILD_$(1)),layout)

# The flow runs as a make of its own. MAKEFLAGS is cleared so that the options
# of this make (jobs, variables) do not leak into it. SYN_HIER=1 keeps every
# module through synthesis, so ABC maps one module at a time rather than the
# whole block as one network. SYN_ABC_AREA=1 maps with the flow's area script,
# one pass where the speed script makes five.
syn_flow = MAKEFLAGS= TMPDIR=/tmp nice make -f $(FLOW_HOME)/Makefile \
           DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(SYN_HOME) NUM_CORES=$(SYN_CORES) \
           QLD_BUILD=$(1) QLD_UNIT=$(or $(2),qld_top) SYNTH_HIERARCHICAL=$(SYN_HIER) \
           ABC_AREA=$(SYN_ABC_AREA)

.PHONY: synth synth-layout pnr gls gls-top syn-check $(PNR_RUNS) $(SYN_UNIT_RUNS)

syn-check:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "error: FLOW_HOME does not point to the OpenROAD flow" >&2; exit 1; }
	@command -v python3 > /dev/null || { echo "error: python3 not found" >&2; exit 1; }
	@command -v $(SLANG) > /dev/null || { echo "error: $(SLANG) not found" >&2; exit 1; }

# -----------------------------------------------------------------------------
# Timing script
# -----------------------------------------------------------------------------
# Run through the flow, so it reads the same libraries, corners and parasitic
# settings as the flow steps. QLD_STAGE names the database to load.
define SYN_TIMING_TCL
source $$::env(SCRIPTS_DIR)/load.tcl
set stage $$::env(QLD_STAGE)
if {$$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc
} else {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $$::env(RESULTS_DIR)/6_final.spef
}

set out [open $$::env(REPORTS_DIR)/qld_timing_$$stage.txt w]
foreach scene {WC BC} {
  puts $$out "slack $$scene setup [sta::worst_slack -scene $$scene -max]"
  puts $$out "slack $$scene hold [sta::worst_slack -scene $$scene -min]"
}
puts $$out "violations setup [sta::endpoint_violation_count max]"
puts $$out "violations hold [sta::endpoint_violation_count min]"

if {$$stage ne "synth"} {
  set routed 0
  set open_nets 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$$net isSpecial] || [$$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$$net getITerms]] + [llength [$$net getBTerms]] < 2} {
      continue
    }
    if {[$$net getWire] eq "NULL"} {
      incr open_nets
    } else {
      incr routed
    }
  }
  puts $$out "nets routed $$routed"
  puts $$out "nets open $$open_nets"
}

# Worst path into and out of the scheduler's named registers, leaving out the
# asynchronous reset checks. A unit without them writes none. A one-character
# wildcard stands between the names, because a flat netlist joins them with a
# dot and a hierarchical one does not.
if {$$stage eq "synth"} {
  foreach {name pattern} {owed *u_share?ctx_owed_o* pick *pass_cmd_o* debt *u_share?ev_debt_q*
                          bucket *u_share?level_q* key *u_admit?adm_last_o*} {
    set cells [get_cells -quiet $$pattern]
    foreach dir {to from} {
      set worst none
      if {[llength $$cells]} {
        foreach end [find_timing_paths -$$dir $$cells -path_delay max -group_path_count 8 -sort_by_slack] {
          set pin [get_full_name [get_property $$end endpoint]]
          if {![regexp {/(RESETN|SETN)$$} $$pin]} {
            set worst "[get_property $$end slack] [get_full_name [get_property $$end startpoint]] $$pin"
            break
          }
        }
      }
      puts $$out "path $$name $$dir $$worst"
    }
  }
}
close $$out

report_checks -scenes WC -path_delay max -sort_by_slack -group_path_count 1000 \
  -endpoint_path_count 1 -format json > $$::env(REPORTS_DIR)/qld_paths_$$stage.json
if {$$stage ne "synth"} {
  report_checks -scenes BC -path_delay min -sort_by_slack -group_path_count 1000 \
    -endpoint_path_count 1 -format json > $$::env(REPORTS_DIR)/qld_hold_$$stage.json
}
endef

$(SYN_HOME):
	mkdir -p $@

# The file function runs when the recipe is expanded, before any of its
# commands, so the folder is made by a prerequisite.
$(SYN_HOME)/timing.tcl: syn/synth.mk | $(SYN_HOME)
	$(file >$@,$(SYN_TIMING_TCL))

# -----------------------------------------------------------------------------
# Synthesis and post-synthesis timing
# -----------------------------------------------------------------------------
# $(1) build name from dv/builds.mk
define syn_synth
	@mkdir -p $(SYN_HOME)/$(1)
	$(SLANG) -q -f $(RTL_F) --top qld_top $(call build_gflags,$(1)) \
	  --ast-json $(SYN_HOME)/$(1)/ctxmem.json --ast-json-scope 'qld_top.g_ctx[0].u_ctxmem'
	$(call syn_flow,$(1)) synth
	$(call syn_flow,$(1)) run RUN_SCRIPT=$(SYN_HOME)/timing.tcl QLD_STAGE=synth RUN_LOG_NAME_STEM=qld_timing_synth
	set -o pipefail; $(SYN_REPORT) synth $(1) --rams | tee $(SYN_HOME)/$(1)/synth_report.txt
endef

synth: syn-check $(SYN_HOME)/timing.tcl
	$(call syn_synth,default)

synth-layout: syn-check $(SYN_HOME)/timing.tcl
	$(call syn_synth,layout)

# One unit alone at the default build (for example make synth-vnu)
$(SYN_UNIT_RUNS): synth-%: syn-check $(SYN_HOME)/timing.tcl
	@mkdir -p $(SYN_HOME)/default-$*
	$(call syn_flow,default,qld_$*) synth
	$(call syn_flow,default,qld_$*) run RUN_SCRIPT=$(SYN_HOME)/timing.tcl QLD_STAGE=synth RUN_LOG_NAME_STEM=qld_timing_synth
	set -o pipefail; $(SYN_REPORT) synth default-$* | tee $(SYN_HOME)/default-$*/synth_report.txt

# -----------------------------------------------------------------------------
# Layout through route, unit by unit at the layout build
# -----------------------------------------------------------------------------
# Each unit runs synthesis to route in a flow variant of its own, so units can
# run in parallel (make -j2 pnr). A unit fails unless it routed clean and met
# setup and hold at both corners.
$(PNR_RUNS): pnr-%: syn-check $(SYN_HOME)/timing.tcl
	@mkdir -p $(SYN_HOME)/$(call pnr_build,qld_$*)-$*
	$(call syn_flow,$(call pnr_build,qld_$*),qld_$*) finish
	$(call syn_flow,$(call pnr_build,qld_$*),qld_$*) run RUN_SCRIPT=$(SYN_HOME)/timing.tcl \
	  QLD_STAGE=final RUN_LOG_NAME_STEM=qld_timing_final
	set -o pipefail; $(SYN_REPORT) final $(call pnr_build,qld_$*)-$* | \
	  tee $(SYN_HOME)/$(call pnr_build,qld_$*)-$*/pnr_report.txt

# The summary is printed even when a unit fails, and then fails too
pnr: syn-check $(SYN_HOME)/timing.tcl
	status=0; \
	$(MAKE) --no-print-directory -k $(PNR_RUNS) gls || status=1; \
	set -o pipefail; $(SYN_REPORT) summary \
	  $(foreach unit,$(PNR_UNITS),$(call pnr_build,$(unit))-$(unit:qld_%=%)) | \
	  tee $(SYN_HOME)/pnr_summary.txt || status=1; \
	exit $$status

# -----------------------------------------------------------------------------
# Gate-level reset from X and top-level test
# -----------------------------------------------------------------------------
# Icarus runs the layout-build netlist of make synth-layout on the ASAP7 cell
# models and the fakeram models of syn/qld_fakeram.v. make gls-top programs
# the code over APB and runs the jobs of GLS_JOBS (sense:rber:iter_cap:queue),
# and every beat is compared with the vectors that the model writes for them.
IVERILOG      ?= iverilog
VVP           ?= vvp
GLS_NETLIST    = $(SYN_HOME)/results/asap7/qld/layout/1_2_yosys.v
GLS_CELLS      = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
GLS_QUEUES     = $(call build_word,layout,4)
GLS_DIR        = $(SYN_HOME)/gls
GLS_CODE      ?= l824_z16
GLS_SEED      ?= 1
GLS_LATENCY   ?= 1
GLS_STALL     ?= 2
GLS_IDLE      ?= 100
GLS_JOBS      ?= hard:0:4:0 hard:1.5e-2:8:0 hard:8e-2:3:1 soft2:4e-2:8:1 hard:6e-2:12:0 \
                 soft3:6e-2:10:1 soft1:3e-2:8:0

gls-top: synth-layout $(MODEL_DIR)/qld_ref
	@command -v $(IVERILOG) > /dev/null || { echo "error: $(IVERILOG) not found" >&2; exit 1; }
	@test -n "$(GLS_CELLS)" || { echo "error: ASAP7 cell models not found under FLOW_HOME" >&2; exit 1; }
	@mkdir -p $(GLS_DIR)/vectors
	$(MODEL_DIR)/qld_ref vectors --code $(GLS_CODE) --seed $(GLS_SEED) --latency $(GLS_LATENCY) \
	  --stall-passes $(GLS_STALL) \
	  --max-rows $(call build_word,layout,5) --msg-w $(call build_word,layout,3) \
	  $(addprefix --job ,$(GLS_JOBS)) --out $(GLS_DIR)/vectors
	cat $(GLS_DIR)/vectors/jobs.txt
	$(IVERILOG) -g2012 -s qld_gate_tb -P qld_gate_tb.NUM_QUEUES=$(GLS_QUEUES) \
	  -o $(GLS_DIR)/qld_gate.vvp rtl/qld_pkg.sv $(GLS_CELLS) syn/qld_fakeram.v \
	  $(GLS_NETLIST) syn/qld_gate_tb.sv 2> $(GLS_DIR)/compile.log || \
	  { cat $(GLS_DIR)/compile.log >&2; exit 1; }
	set -o pipefail; $(VVP) -n $(GLS_DIR)/qld_gate.vvp +vectors=$(GLS_DIR)/vectors \
	  +idle_cycles=$(GLS_IDLE) | tee $(GLS_DIR)/top.log
	grep -q '^PASS' $(GLS_DIR)/top.log

gls: gls-top
	set -o pipefail; $(VVP) -n $(GLS_DIR)/qld_gate.vvp | tee $(GLS_DIR)/run.log
	grep -q '^PASS' $(GLS_DIR)/run.log
