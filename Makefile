# Erlian-DBA build, lint and tests

include tools/tools.mk

BUILD := build
JOBS ?= $(shell nproc)
ifeq ($(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS)
endif

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
SBY ?= sby
VERIBLE_FORMAT ?= verible-verilog-format

TOP := eld_top
TOP_F := rtl/eld_top.f
MACRO_F := rtl/macro_models.f
CHECKERS_F := dv/checkers.f
LINT_WAIVERS := rtl/lint_waivers.vlt
SDC := syn/eld_top.sdc

# Shipped builds and their parameters
BUILDS := full small
PARAMS_full :=
PARAMS_small := NUM_PORTS=2 ONUS_PER_PORT=32 ALLOCS_PER_PORT=64

# Unit tests in dv/unit/<name>, one a line, as name or name.seed
UNIT_TESTS += common_sync
UNIT_TESTS += common_fifo
UNIT_TESTS += common_async_fifo
UNIT_TESTS += common_ram
UNIT_TESTS += common_secded
UNIT_TESTS += map
UNIT_TESTS += rng_drift
UNIT_TESTS += up_input
UNIT_TESTS += up_payload
UNIT_TESTS += up_pack
UNIT_TESTS += regs
UNIT_TESTS += err
UNIT_TESTS += frame_core
UNIT_TESTS += top_smoke
UNIT_TESTS += dba
UNIT_TESTS += dba_full
UNIT_TESTS += table_ctrl
UNIT_TESTS += table_sla
UNIT_TESTS += table_report
UNIT_TESTS += table_hint
UNIT_TESTS += table_scrub
UNIT_TESTS += table_scrub_dba
UNIT_TESTS += table_init
UNIT_TESTS += rng
UNIT_TESTS += sup_lane
UNIT_TESTS += sup_lane_cut
UNIT_TESTS += sup_lane_pend
UNIT_TESTS += sup_events
UNIT_TESTS += ingest
UNIT_TESTS += hint_admit

# Top-level tests of the harness, one a line, as test.seed
# Top-level harness runs, one a line, as test@set.seed, on the parameter sets below.
# Every run goes under Verilator; those also in TOP_TESTS_SIM go under the simulator too.
HARNESS_SETS := min mid max
HARNESS_PARAMS_min := 1 32 64
HARNESS_PARAMS_mid := 4 128 256
HARNESS_PARAMS_max := 8 256 1024
TOP_TESTS += one_port@min.1
TOP_TESTS += all_ports@min.1
TOP_TESTS += latency@min.1
TOP_TESTS += pass_cycles@min.1
TOP_TESTS += resets@min.1
TOP_TESTS += sla_64@min.1
TOP_TESTS += faults@min.1
TOP_TESTS += rogue@min.1
TOP_TESTS += map_withheld@min.1
TOP_TESTS += axil_rules@min.1
TOP_TESTS += table_errors@min.1
TOP_TESTS += poll_recovery@min.1
TOP_TESTS += stamped_reports@min.1
TOP_TESTS += drift_tracking@min.1
TOP_TESTS += min_grant_burst@min.1
TOP_TESTS += drift_all_onus@min.1
TOP_TESTS += sla_uncorrectable@min.1
TOP_TESTS += port_disable@min.1
TOP_TESTS += buffer_overflow@min.1
TOP_TESTS += pass_overrun@min.1
TOP_TESTS += register_limits@min.1
TOP_TESTS += sla_commit@min.1
TOP_TESTS += windows@min.1
TOP_TESTS += map_lead@min.1
TOP_TESTS += report_faults@min.1
TOP_TESTS += ranging@min.1
TOP_TESTS += drift_full_load@min.1
TOP_TESTS += sla_mixed@min.1
TOP_TESTS += fec_corrected@min.1
TOP_TESTS += event_storm@min.1
TOP_TESTS += rogue_stays_on@min.1
TOP_TESTS += map_lead_held@min.1
TOP_TESTS += poisoned_unsent@min.1
TOP_TESTS += drift_full_load_lead1@min.1
TOP_TESTS += drift_full_load_lead2@min.1
TOP_TESTS += map_lead_held_lead0@min.1
TOP_TESTS += map_lead_held_lead1@min.1
TOP_TESTS += table_errors_busy@min.1
TOP_TESTS += line_reset_short@min.1
TOP_TESTS += line_reset_short_lead0@min.1
TOP_TESTS += line_reset_walk@min.1
TOP_TESTS += scrub_traffic@min.1
TOP_TESTS += table_stored@min.1
TOP_TESTS += table_stored_dba@min.1
TOP_TESTS += payload_storm@min.1
TOP_TESTS += report_gap@min.1
TOP_TESTS += dual_rate@min.1
TOP_TESTS += rate_mismatch@min.1
TOP_TESTS += ranging_25g@min.1
TOP_TESTS += stream_25g@min.1
TOP_TESTS += stream_two_25g@min.1
TOP_TESTS += faults_dual@min.1
TOP_TESTS += rate_change@min.1
TOP_TESTS += occ_limits@min.1
TOP_TESTS += coop_hints@min.1
TOP_TESTS += hint_boundary@min.1
TOP_TESTS += hint_lead_change@min.1
TOP_TESTS += hint_stale@min.1
TOP_TESTS += hint_rate@min.1
TOP_TESTS += grant_once@min.1
TOP_TESTS += grant_once_lead1@min.1
TOP_TESTS += grant_once_lead2@min.1
TOP_TESTS += report_gap_record@min.1
TOP_TESTS += lost_reports@min.1
TOP_TESTS += lost_reports_lead1@min.1
TOP_TESTS += lost_reports_lead2@min.1
TOP_TESTS += lost_reports_exact@min.1
TOP_TESTS += lost_reports_exact_lead1@min.1
TOP_TESTS += lost_reports_exact_lead2@min.1
TOP_TESTS += lost_runs@min.1
TOP_TESTS += lost_runs_lead1@min.1
TOP_TESTS += lost_runs_lead2@min.1
TOP_TESTS += lost_window@min.1
TOP_TESTS += lost_window_lead1@min.1
TOP_TESTS += lost_window_lead2@min.1
TOP_TESTS += one_port@mid.1
TOP_TESTS += all_ports@mid.1
TOP_TESTS += latency@mid.1
TOP_TESTS += pass_cycles@mid.1
TOP_TESTS += resets@mid.1
TOP_TESTS += stamped_reports@mid.1
TOP_TESTS += port_disable@mid.1
TOP_TESTS += table_errors@mid.1
TOP_TESTS += sla_mixed@mid.1
TOP_TESTS += sla_mixed_lead2@mid.1
TOP_TESTS += poisoned_unsent@mid.1
TOP_TESTS += drift_full_load_lead1@mid.1
TOP_TESTS += drift_full_load_lead2@mid.1
TOP_TESTS += table_errors_busy@mid.1
TOP_TESTS += map_lead_held_lead0@mid.1
TOP_TESTS += map_lead_held_lead1@mid.1
TOP_TESTS += event_storm@mid.1
TOP_TESTS += scrub_traffic@mid.1
TOP_TESTS += table_stored@mid.1
TOP_TESTS += table_stored_dba@mid.1
TOP_TESTS += payload_storm@mid.1
TOP_TESTS += dual_rate@mid.1
TOP_TESTS += rate_mismatch@mid.1
TOP_TESTS += faults_dual@mid.1
TOP_TESTS += coop_hints@mid.1
TOP_TESTS += hint_boundary@mid.1
TOP_TESTS += hint_stale@mid.1
TOP_TESTS += hint_rate@mid.1
TOP_TESTS += grant_once@mid.1
TOP_TESTS += grant_once_lead1@mid.1
TOP_TESTS += grant_once_lead2@mid.1
TOP_TESTS += all_ports@mid.2
TOP_TESTS += faults@mid.2
TOP_TESTS += stamped_reports@mid.2
TOP_TESTS += sla_coop_frame@min.1
TOP_TESTS += sla_coop@min.1
TOP_TESTS += hint_errors@min.1
TOP_TESTS += hint_resets@min.1
TOP_TESTS += hint_errors@mid.1
TOP_TESTS += all_ports@max.1
TOP_TESTS += pass_cycles@max.1
TOP_TESTS += hint_rate@max.1
TOP_TESTS += coop_hints@max.1
# grant_once measures the target of grant accounting by map frame on eight ports at lead 2, where
# the most maps follow a report; leads 0 and 1 run there in make regress
TOP_TESTS += grant_once_lead2@max.1
# grant_once at max at leads 0 and 1 (lead 2 at max, and every lead at min and mid, in CI), and
# report_gap_record at mid (min in CI)
REGRESS_TESTS += report_gap_record@mid.1
REGRESS_TESTS += grant_once@max.1
REGRESS_TESTS += grant_once_lead1@max.1
# Runs of make regress only, outside CI: the max-set runs that measure no target
# of the requirements, and sla_64, whose SLA target sla_mixed measures at the same
# set under mixed classes and corrupted reports. make regress runs these and every
# test of make test.
REGRESS_TESTS += sla_64@max.1
REGRESS_TESTS += one_port@max.1
REGRESS_TESTS += resets@max.1
REGRESS_TESTS += stamped_reports@max.1
REGRESS_TESTS += min_grant_burst@max.1
REGRESS_TESTS += drift_all_onus@max.1
REGRESS_TESTS += port_disable@max.1
REGRESS_TESTS += table_errors@max.1
REGRESS_TESTS += sla_uncorrectable@max.1
REGRESS_TESTS += map_lead@max.1
REGRESS_TESTS += report_faults@max.1
REGRESS_TESTS += ranging@max.1
REGRESS_TESTS += drift_full_load@max.1
REGRESS_TESTS += fec_corrected@max.1
REGRESS_TESTS += rogue_stays_on@max.1
REGRESS_TESTS += map_lead_held@max.1
REGRESS_TESTS += line_reset_short@max.1
REGRESS_TESTS += line_reset_short_lead0@max.1
REGRESS_TESTS += line_reset_walk@max.1
# Dual-rate runs beyond CI: the targets that need eight ports and the other sets
REGRESS_TESTS += dual_rate@max.1
REGRESS_TESTS += rate_mismatch@max.1
REGRESS_TESTS += faults_dual@max.1
REGRESS_TESTS += ranging_25g@mid.1
REGRESS_TESTS += ranging_25g@max.1
# sla_dual measures the 64-frame target of sla_mixed, which takes some 140 s of
# processor time even at min
REGRESS_TESTS += sla_dual@min.1
REGRESS_TESTS += sla_dual@mid.1
REGRESS_TESTS += sla_dual@max.1
REGRESS_TESTS += stream_25g@mid.1
REGRESS_TESTS += stream_25g@max.1
REGRESS_TESTS += stream_two_25g@mid.1
REGRESS_TESTS += stream_two_25g@max.1
REGRESS_TESTS += rate_change@mid.1
REGRESS_TESTS += occ_limits@mid.1
REGRESS_TESTS += hint_boundary@max.1
REGRESS_TESTS += hint_lead_change@max.1
REGRESS_TESTS += hint_stale@max.1
# sla_coop measures its target at max in some 450 s of processor time
REGRESS_TESTS += sla_coop@max.1
REGRESS_TESTS += sla_coop_frame@max.1
# Runs moved out of CI to keep make ci within 20 minutes on 8 cores and 70 on 2.
# Each is of a test that CI still runs at a smaller set (named with it), and these
# took the most processor time of such runs (given with each). The max runs
# measure targets of the requirements, which make regress then measures before a
# release.
# sla_mixed: the SLA target, 300 s (mid and min in CI)
REGRESS_TESTS += sla_mixed@max.1
# faults: the fault classification target, 190 s (mid.2 and min in CI)
REGRESS_TESTS += faults@max.1
# rogue: the rogue detection target, 170 s (min in CI)
REGRESS_TESTS += rogue@max.1
# latency: the report-to-grant target, 120 s (mid and min in CI)
REGRESS_TESTS += latency@max.1
# line_reset_short, 210 s (min in CI)
REGRESS_TESTS += line_reset_short@mid.1
# report_gap, 180 s (min in CI)
REGRESS_TESTS += report_gap@mid.1
# sla_coop, 150 s (min in CI, which passes in 60 s)
REGRESS_TESTS += sla_coop@mid.1
# sla_64, 140 s (min in CI)
REGRESS_TESTS += sla_64@mid.2
# line_reset_short_lead0, 140 s (min in CI)
REGRESS_TESTS += line_reset_short_lead0@mid.1
# line_reset_walk, 130 s (min in CI)
REGRESS_TESTS += line_reset_walk@mid.1
# report_faults, 110 s (min in CI)
REGRESS_TESTS += report_faults@mid.2
# hint_lead_change, 90 s (min in CI)
REGRESS_TESTS += hint_lead_change@mid.1
# ranging, 80 s (min in CI)
REGRESS_TESTS += ranging@mid.1
# hint_resets, 70 s (min in CI)
REGRESS_TESTS += hint_resets@mid.1
# sla_coop_frame, 70 s (min in CI)
REGRESS_TESTS += sla_coop_frame@mid.1
# sla_mixed at map leads 0 and 2, beside the lead 1 of its CI runs, some 340 s of processor
# time each at max. CI runs lead 2 at mid.
REGRESS_TESTS += sla_mixed_lead0@max.1
REGRESS_TESTS += sla_mixed_lead2@max.1
# report_gap_record takes some 330 s of processor time at max, for 759 short frames
REGRESS_TESTS += report_gap_record@max.1
# lost_reports at every lead at mid and max (min in CI), some 150 s and 330 s of processor time
# each for the 64-frame window of sla_mixed on every port
REGRESS_TESTS += lost_reports@mid.1
REGRESS_TESTS += lost_reports_lead1@mid.1
REGRESS_TESTS += lost_reports_lead2@mid.1
REGRESS_TESTS += lost_reports@max.1
REGRESS_TESTS += lost_reports_lead1@max.1
REGRESS_TESTS += lost_reports_lead2@max.1
# lost_reports_exact at every lead at mid and max (min in CI), the same ports and times as
# lost_reports, which holds the event and run targets while these hold the exact targets
REGRESS_TESTS += lost_reports_exact@mid.1
REGRESS_TESTS += lost_reports_exact_lead1@mid.1
REGRESS_TESTS += lost_reports_exact_lead2@mid.1
REGRESS_TESTS += lost_reports_exact@max.1
REGRESS_TESTS += lost_reports_exact_lead1@max.1
REGRESS_TESTS += lost_reports_exact_lead2@max.1
# lost_runs and lost_window at every lead at mid and max (min in CI), some 200 s and 390 s of
# processor time each for the same targets on every port
REGRESS_TESTS += lost_runs@mid.1
REGRESS_TESTS += lost_runs_lead1@mid.1
REGRESS_TESTS += lost_runs_lead2@mid.1
REGRESS_TESTS += lost_window@mid.1
REGRESS_TESTS += lost_window_lead1@mid.1
REGRESS_TESTS += lost_window_lead2@mid.1
REGRESS_TESTS += lost_runs@max.1
REGRESS_TESTS += lost_runs_lead1@max.1
REGRESS_TESTS += lost_runs_lead2@max.1
REGRESS_TESTS += lost_window@max.1
REGRESS_TESTS += lost_window_lead1@max.1
REGRESS_TESTS += lost_window_lead2@max.1

TOP_TESTS_SIM += axil_rules@min.1
# Harness runs under the simulator of make regress only, outside CI, because the
# simulator's harness runs them ten to twenty times slower than Verilator's
REGRESS_TESTS_SIM += one_port@min.1
REGRESS_TESTS_SIM += resets@min.1

# Programs that test the reference model alone
MODEL_TESTS := model_tests model_loop

# Tests that are known to fail, one a line with its reason in a comment above,
# as a test id (unit-common_fifo.3-vl) or a pattern (unit-common_fifo.3-%)
KNOWN_FAILING :=
# report_gap_record at max: the host reads of every port's state entries after a gap outlast
# the frame at eight ports, and the last entries read (the end of port 6 and the start of
# port 7) meet the next pass's writes, so they differ from the model's state of the frame
KNOWN_FAILING += top-report_gap_record@max.1-vl

# Modules that elaboration keeps as black boxes besides the SRAM macros
ELAB_BLACKBOXES :=

DEFAULT_SEED := 1
TEST_TIMEOUT ?= 1800
VL_FLAGS := --assert --x-assign unique --x-initial unique -Wno-fatal
VL_RUN_ARGS = +verilator+rand+reset+2 +verilator+seed+$(1)

# Verilator builds compile under this make's own job slots, through a compiler
# cache in the build folder where ccache is installed. Most unit testbenches run for
# seconds, so their C++ is compiled without optimization, and in one file, which
# costs less than two precompiled headers and a compiler start for every file.
CCACHE := $(shell command -v ccache 2> /dev/null)
export CCACHE_DIR := $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)
VL_MAKE = $(MAKE) --no-print-directory -C $(1) -f $(2).mk $(if $(CCACHE),OBJCACHE=ccache)
UNIT_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 VM_PARALLEL_BUILDS=0
# These run for minutes, so their evaluation code is optimized, and optimized
# again across files when it is linked, so that the runtime's assertion control
# checks are inlined into every assertion. gcc-ar writes the archive of the
# Verilated objects, because plain ar indexes their link-time code only where the
# compiler's plugin is installed.
UNIT_OPTIMIZED := up_input sup_lane_cut
UNIT_OPTIMIZED_OPT := OPT_FAST="-O2 -flto" OPT_SLOW=-O0 OPT_GLOBAL="-O2 -flto" \
	USER_LDFLAGS="-O2 -flto=$(JOBS)" AR=gcc-ar
unit_opt = $(if $(filter $(1),$(UNIT_OPTIMIZED)),$(UNIT_OPTIMIZED_OPT),$(UNIT_OPT))
# The harness runs for minutes, so its evaluation code, model and tests are
# optimized, but not the code that only builds the model at time 0. It is
# compiled by clang, whose code runs the harness faster than gcc's and takes less
# time to compile, with ThinLTO, which inlines the runtime's assertion control
# checks. The unit testbenches stay with gcc, because clang does not build the
# Verilator runtime's timing support that they use.
HARNESS_CXX ?= clang++
HARNESS_COMPILE := CXX=$(HARNESS_CXX) OPT_FAST="-O2 -flto=thin" OPT_SLOW=-O0 OPT_GLOBAL="-O2 -flto=thin"
HARNESS_OPT := $(HARNESS_COMPILE) LINK=$(HARNESS_CXX) AR=llvm-ar \
	USER_LDFLAGS="-O2 -flto=thin -fuse-ld=lld -Wl,--thinlto-jobs=$(JOBS)"
# The simulator's harness spends its time in the simulator, not in this code, so
# its code is compiled without optimization
SIM_HARNESS_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

# Synthesis libraries: ASAP7 slow corner, macros last
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
CELL_LIBS := $(addprefix $(LIB_DIR)/asap7sc7p5t_, \
	AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz \
	OA_RVT_SS_nldm_211120.lib.gz \
	SEQ_RVT_SS_nldm_220123.lib \
	SIMPLE_RVT_SS_nldm_211120.lib.gz)
DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Names and seeds of test entries
test_name = $(basename $(1))
test_seed = $(or $(patsubst .%,%,$(suffix $(1))),$(DEFAULT_SEED))

UNIT_NAMES := $(sort $(call test_name,$(UNIT_TESTS)))
MACRO_MODELS := $(addprefix $(dir $(MACRO_F)),$(shell grep -v '^[-+/]' $(MACRO_F)))
MACROS := $(basename $(notdir $(MACRO_MODELS)))
SOURCES := $(shell find rtl dv -type f) Makefile tools/tools.mk
MODEL_SRCS := $(addprefix dv/model/,eld_crc16.cpp eld_records.cpp eld_model.cpp eld_supervisor.cpp)
MODEL_SRCS += dv/model/eld_hints.cpp
HARNESS_SRCS := $(MODEL_SRCS) $(addprefix dv/harness/,eld_main.cpp eld_harness.cpp eld_setup.cpp eld_tests.cpp \
	eld_tests_review.cpp eld_tests_reports.cpp eld_tests_ranging.cpp eld_tests_drift.cpp eld_tests_sla.cpp \
	eld_tests_behaviours.cpp eld_tests_events.cpp eld_tests_line.cpp eld_tests_stored.cpp onu_population.cpp \
	eld_invariants.cpp)
HARNESS_SRCS += dv/harness/eld_tests_hints.cpp
HARNESS_SRCS += dv/harness/eld_tests_coop.cpp
HARNESS_SRCS += dv/harness/eld_sla_window.cpp
HARNESS_SRCS += dv/harness/eld_tests_grant.cpp
HARNESS_SRCS += dv/harness/eld_tests_lost.cpp

# Parts of a top-level entry test@set.seed
top_name = $(word 1,$(subst @, ,$(basename $(1))))
top_set = $(word 2,$(subst @, ,$(basename $(1))))

.DEFAULT_GOAL := help
.SECONDEXPANSION:

.PHONY: help ci lint elab test regress coverage synth check-tools clean

help:
	@echo "Targets:"
	@echo "  lint         Verilator -Wall and slang on each build, slang on the testbenches,"
	@echo "               Verible's default format on the RTL"
	@echo "  elab         synthesis tool's elaboration check of the full build"
	@echo "  test         unit and top-level tests under both simulators"
	@echo "  regress      every test of make test and the runs outside CI (REGRESS_TESTS)"
	@echo "  ci           lint, test, elab, coverage, formal and mutants"
	@echo "  coverage     line and branch coverage of the RTL over the unit and top-level tests"
	@echo "  formal       SymbiYosys proofs and covers in dv/formal"
	@echo "  mutants      the committed mutant table, each mutant against its unit test"
	@echo "  mutants-table draw the mutants of the units in MUTANT_UNITS into the table"
	@echo "  mutants-table-changed draw MUTANT_COUNT more mutants on the RTL lines changed since MUTANT_BASE"
	@echo "  synth        synthesis of the full build at the slow corner (outside CI)"
	@echo "  pnr          layout of eld_top at the sets of LAYOUT_SETS, both corners (outside CI)"
	@echo "  pnr-eq       equivalence of each routed netlist with the RTL (outside CI)"
	@echo "  rtl-eq       equivalence of RTL_EQ_TOP with its RTL at revision RTL_EQ_BASE (outside CI)"
	@echo "  gates-test   top-level test of the min set's synthesized netlist (outside CI)"
	@echo "  gates-reset  the min set's netlist from unknown state through reset (outside CI)"
	@echo "  check-tools  tools on PATH and their versions"
	@echo "  clean        remove $(BUILD)/"
	@echo "Single tests: test-unit-<entry>-sim, test-unit-<entry>-vl, test-top-<entry>-sim, test-top-<entry>-vl"

# Every step in one make, so that each test runs once for the test and coverage
# reports alike, with the harness builds started first
HARNESS_USED = $(sort $(foreach t,$(TOP_TESTS),$(BUILD)/harness/$(call top_set,$(t))-vl/eld_harness) \
	$(foreach t,$(TOP_TESTS_SIM),$(BUILD)/harness/$(call top_set,$(t))-sim/eld_harness))
CI_GOALS = $(HARNESS_USED) \
	$(addprefix test-,$(foreach set,max mid min,$(foreach id,$(TOP_IDS),$(if $(findstring @$(set).,$(id)),$(id))))) \
	lint elab formal mutants test-all $(COV)/reference.dat

ci:
	@rm -rf $(RESULTS)
	@mkdir -p $(COV)
	@touch $(COV)/started
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -k $(CI_GOALS) CI_ORDER=1 || status=1; \
	$(MAKE) --no-print-directory test-report || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	cat $$(find $(BUILD) -name build.cpu) 2> /dev/null | awk '{ total += $$1 + $$2 } \
	  END { if (NR) printf "%d Verilator builds took %.0f s of processor time\n", NR, total }'; \
	echo "make ci took $$(( $$(date +%s) - start )) s on a machine of $$(nproc) cores"; \
	if [ $$status -ne 0 ]; then echo "make ci: FAILED"; exit 1; fi; \
	echo "make ci: passed"

clean:
	rm -rf $(BUILD)

check-tools:
	@for tool in $(VERILATOR) $(SLANG) $(VERIBLE_FORMAT) $(YOSYS) $(SBY) eqy g++ $(HARNESS_CXX) ld.lld llvm-ar \
	  python3 $(TEAM_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool" >&2; exit 1; }; \
	done
	$(TOOL_VERSIONS)
	@printf '  %-10s %s\n' verilator "$$($(VERILATOR) --version)" slang "$$($(SLANG) --version)" \
	  verible "$$($(VERIBLE_FORMAT) --version | head -n 2 | tr '\t\n' '  ')" \
	  $(HARNESS_CXX) "$$($(HARNESS_CXX) --version | head -n 1)"

# Run a command into a log and show the log's tail if it fails
# $(call logged,log,label,command)
define logged
	@mkdir -p $(dir $(1))
	@echo "  $(2)"
	@$(3) > $(1) 2>&1 || { tail -n 40 $(1); echo "FAILED: $(2), see $(1)"; exit 1; }
endef

# Lint

LINT_VL := $(addprefix lint-verilator-,$(BUILDS))
LINT_SLANG := $(addprefix lint-slang-,$(BUILDS))
LINT_TB := $(addprefix lint-tb-,$(UNIT_NAMES))
.PHONY: $(LINT_VL) $(LINT_SLANG) $(LINT_TB) lint-gates lint-format

lint: $(LINT_VL) $(LINT_SLANG) $(LINT_TB) lint-gates lint-format

$(LINT_VL): lint-verilator-%:
	$(call logged,$(BUILD)/lint/verilator-$*.log,lint $* build with Verilator,\
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -F $(TOP_F) -F $(MACRO_F) \
	--top-module $(TOP) $(addprefix -G,$(PARAMS_$*)))

$(LINT_SLANG): lint-slang-%:
	$(call logged,$(BUILD)/lint/slang-$*.log,lint $* build and checkers with slang,\
	$(SLANG) -Werror --top $(TOP) -F $(TOP_F) -F $(MACRO_F) -F $(CHECKERS_F) \
	$(addprefix -G ,$(PARAMS_$*)))

# Files named by a file list and by the -F lists it names, each relative to its own list
# $(call list_files,file list)
list_files = $(addprefix $(dir $(1)),$(shell grep -v '^[-+/]' $(1))) \
	$(foreach list,$(shell sed -n 's/^-F *//p' $(1)),$(call list_files,$(dir $(1))$(list)))

# Headers in the include folders of a file list and of the -F lists it names
# $(call list_headers,file list)
list_headers = $(wildcard $(addsuffix /*.vh,$(addprefix $(dir $(1)),$(shell sed -n 's/^+incdir+//p' $(1))))) \
	$(foreach list,$(shell sed -n 's/^-F *//p' $(1)),$(call list_headers,$(dir $(1))$(list)))

RTL_FORMAT_FILES = $(sort $(call list_files,$(TOP_F)) $(call list_files,$(MACRO_F)) $(call list_headers,$(TOP_F)))
FORMAT_DIR := $(BUILD)/lint/format

# Compare every shipped RTL file and header with Verible's output at its default settings
lint-format:
	@rm -rf $(FORMAT_DIR)
	@mkdir -p $(FORMAT_DIR)
	@echo "  check the RTL against Verible's default format"
	@command -v $(VERIBLE_FORMAT) > /dev/null || { echo "FAILED: $(VERIBLE_FORMAT) is not on PATH"; exit 1; }
	@files="$(RTL_FORMAT_FILES)"; \
	[ -n "$$files" ] || { echo "FAILED: no RTL files found through $(TOP_F)"; exit 1; }; \
	for file in $$files; do \
	  out=$(FORMAT_DIR)/$$(echo $$file | tr / _); \
	  if ! $(VERIBLE_FORMAT) $$file > $$out 2> $$out.err || [ -s $$out.err ]; then \
	    echo "  cannot format $$file: $$(head -n 1 $$out.err)"; \
	  elif ! cmp -s $$file $$out; then \
	    echo "  not formatted: $$file ($$(diff $$file $$out | grep -c '^<') lines differ)"; \
	  fi; \
	done 2>&1 | tee $(FORMAT_DIR)/format.log; \
	failed=$$(grep -c -e '^  not formatted: ' -e '^  cannot format ' $(FORMAT_DIR)/format.log); \
	total=$$(echo $$files | wc -w); \
	if [ $$failed -ne 0 ]; then \
	  echo "FAILED: $$failed of $$total RTL files fail the format check" \
	    "(verible-verilog-format --inplace FILE puts one into it)"; exit 1; \
	fi; \
	echo "  all $$total RTL files are in Verible's default format"

# Testbenches are held to errors only
$(LINT_TB): lint-tb-%:
	$(call logged,$(BUILD)/lint/slang-tb_$*.log,parse tb_$* with slang,\
	$(SLANG) --top tb_$* -F dv/unit/$*/tb.f)

# The gate-level reset testbench must connect every port of the top. It is read
# against the RTL top, whose default build has eight ports.
lint-gates:
	$(call logged,$(BUILD)/lint/slang-tb_gates_reset.log,check that tb_gates_reset connects every port,\
	$(SLANG) -Werror -Wunconnected-port --timescale 1ns/1ps --top tb_gates_reset -G NUM_PORTS=8 \
	-F $(TOP_F) -F $(MACRO_F) dv/gates/tb_gates_reset.sv)

# Elaboration

elab: $(BUILD)/elab/macro_boxes.v
	$(call logged,$(BUILD)/elab/elab.log,elaboration check of the full build,\
	$(call ELAB_RUN,$(TOP),$(TOP_F),$<,$(ELAB_BLACKBOXES)))

# Declare the SRAM macros by their ports alone
$(BUILD)/elab/macro_boxes.v: $(MACRO_F) $(MACRO_MODELS)
	@mkdir -p $(dir $@)
	@echo "  declare the SRAM macros as black boxes"
	@$(YOSYS) -q -p "read_verilog -lib $(MACRO_MODELS); write_verilog -blackboxes $@"

# Tests

UNIT_IDS := $(foreach t,$(UNIT_TESTS),unit-$(t)-sim unit-$(t)-vl)
TOP_IDS := $(foreach t,$(TOP_TESTS),top-$(t)-vl) $(foreach t,$(TOP_TESTS_SIM),top-$(t)-sim)
MODEL_IDS := $(addprefix model-,$(MODEL_TESTS))
TEST_IDS := $(MODEL_IDS) $(UNIT_IDS) $(TOP_IDS)
REGRESS_IDS := $(TEST_IDS) $(foreach t,$(REGRESS_TESTS),top-$(t)-vl) $(foreach t,$(REGRESS_TESTS_SIM),top-$(t)-sim)
RESULTS := $(BUILD)/test/results
COV := $(BUILD)/coverage

# Processor time of each run and build, where the time command is installed
TIME_CMD := $(wildcard /usr/bin/time)
# $(call timed,file): prefix that writes the processor time of a command to the file
timed = $(if $(TIME_CMD),$(TIME_CMD) -q -f '%U %S' -o $(1))

# Run one test, then record and print its result; only an unlisted failure fails.
# A run given a coverage file keeps it only when it passes.
# $(call run_test,id,command[,coverage file])
define run_test
	@mkdir -p $(RESULTS) $(COV)
	@echo "  run   $(1)"
	@log=$(BUILD)/test/$(1).log; start=$$(date +%s); $(if $(3),rm -f $(3);) rm -f $(RESULTS)/$(1).cpu; \
	$(if $(TIME_CMD),$(TIME_CMD) -q -f '%U %S' -o $(RESULTS)/$(1).cpu) \
	timeout $(TEST_TIMEOUT) $(2) $(if $(3),+verilator+coverage+file+$(3)) > $$log 2>&1; status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	cpu=$$(awk '{ printf "%d", $$1 + $$2 }' $(RESULTS)/$(1).cpu 2> /dev/null); \
	known=$(if $(filter $(KNOWN_FAILING),$(1)),yes,no); \
	if [ $$status -eq 0 ] && grep -q "TEST PASSED" $$log; then \
	  result=PASS; [ $$known = no ] || result="PASS, listed in KNOWN_FAILING"; \
	else \
	  $(if $(3),rm -f $(3);) \
	  why="exit $$status"; [ $$status -ne 124 ] || why="timed out after $(TEST_TIMEOUT) s"; \
	  [ $$status -ne 0 ] || why="no TEST PASSED"; \
	  result="FAIL ($$why)"; [ $$known = no ] || result="known failure ($$why)"; \
	fi; \
	echo "$$result" > $(RESULTS)/$(1); \
	echo "$$seconds" > $(RESULTS)/$(1).seconds; \
	case $$result in \
	  FAIL*) tail -n 20 $$log; echo "  $$result  $(1), see $$log"; exit 1;; \
	  *) echo "  $$result  $(1) ($$seconds s$${cpu:+, $$cpu s of processor time})";; \
	esac
endef

# Print the result of every test of a list; a failure or a test not run fails
# $(call test_summary,ids,target)
define test_summary
	@echo "Test summary:"; \
	passed=0; failed=0; known=0; \
	for id in $(1); do \
	  result="$$(cat $(RESULTS)/$$id 2>/dev/null || echo 'NOT RUN')"; \
	  printf '  %-48s %s\n' "$$id" "$$result"; \
	  case "$$result" in \
	    PASS*) passed=$$((passed + 1));; \
	    known*) known=$$((known + 1));; \
	    *) failed=$$((failed + 1));; \
	  esac; \
	done; \
	echo "  $$passed passed, $$failed failed, $$known listed in KNOWN_FAILING"; \
	cat $(RESULTS)/*.cpu 2> /dev/null | awk '{ total += $$1 + $$2 } \
	  END { if (NR) printf "  %d runs took %.0f s of processor time\n", NR, total }'; \
	if [ $$failed -ne 0 ]; then echo "make $(2): FAILED"; exit 1; fi; \
	echo "make $(2): passed"
endef

.PHONY: test-all test-report regress regress-all

test:
	@rm -rf $(RESULTS)
	@$(MAKE) --no-print-directory -k test-all || true
	@$(MAKE) --no-print-directory test-report

test-all: $(addprefix test-,$(TEST_IDS))

test-report:
	$(call test_summary,$(TEST_IDS),test)

# Every test of the project, the runs that CI leaves out among them
regress:
	@rm -rf $(RESULTS)
	@$(MAKE) --no-print-directory -k regress-all || true
	$(call test_summary,$(REGRESS_IDS),regress)

regress-all: $(addprefix test-,$(REGRESS_IDS))

UNIT_SIM := $(patsubst %,test-unit-%-sim,$(UNIT_TESTS))
UNIT_VL := $(patsubst %,test-unit-%-vl,$(UNIT_TESTS))
TOP_SIM := $(patsubst %,test-top-%-sim,$(TOP_TESTS_SIM) $(REGRESS_TESTS_SIM))
TOP_VL := $(patsubst %,test-top-%-vl,$(sort $(TOP_TESTS) $(REGRESS_TESTS)))
.PHONY: $(UNIT_SIM) $(UNIT_VL) $(TOP_SIM) $(TOP_VL)

$(UNIT_SIM): test-unit-%-sim:
	$(call run_test,unit-$*-sim,$(call SIM_RUN,dv/unit/$(call test_name,$*)/tb.f,tb_$(call test_name,$*),$(call test_seed,$*)))

# Elaborate a unit testbench under the simulator without running it
UNIT_ELAB := $(patsubst %,elab-unit-%-sim,$(UNIT_NAMES))
.PHONY: $(UNIT_ELAB)
$(UNIT_ELAB): elab-unit-%-sim:
	$(call logged,$(BUILD)/unit/$*/sim/elab.log,elaborate tb_$* with the simulator,\
	$(call SIM_ELAB,dv/unit/$*/tb.f,tb_$*))

$(UNIT_VL): test-unit-%-vl: $$(BUILD)/unit/$$(call test_name,$$*)/vl/sim
	$(call run_test,unit-$*-vl,$< $(call VL_RUN_ARGS,$(call test_seed,$*)),$(COV)/unit-$*-vl.dat)

$(TOP_SIM): test-top-%-sim: $$(BUILD)/harness/$$(call top_set,$$*)-sim/eld_harness
	$(call run_test,top-$*-sim,$< +test=$(call top_name,$*) +seed=$(call test_seed,$*) $(call VL_RUN_ARGS,$(call test_seed,$*)))

# In make ci the mid and max harnesses wait for the min harness, whose build puts
# the harness's own objects and the Verilator runtime into the compiler cache, so
# that the three builds do not each compile them at the same time
ifdef CI_ORDER
$(BUILD)/harness/mid-vl/eld_harness $(BUILD)/harness/max-vl/eld_harness: | $(BUILD)/harness/min-vl/eld_harness
endif

$(TOP_VL): test-top-%-vl: $$(BUILD)/harness/$$(call top_set,$$*)-vl/eld_harness
	$(call run_test,top-$*-vl,$< +test=$(call top_name,$*) +seed=$(call test_seed,$*) $(call VL_RUN_ARGS,$(call test_seed,$*)))

.PHONY: $(addprefix test-,$(MODEL_IDS))
test-model-model_tests: $(BUILD)/model/model_tests
	$(call run_test,model-model_tests,$<)

# The closed loop of model and ONU population runs with 10% of reports bad
test-model-model_loop: $(BUILD)/model/model_loop
	$(call run_test,model-model_loop,$< 0.1)

$(BUILD)/model/model_tests: $(MODEL_SRCS) dv/model/model_tests.cpp $(wildcard dv/model/*.h)
	@mkdir -p $(dir $@)
	@echo "  build the model tests"
	@$(CXX) $(MODEL_CXXFLAGS) -o $@ $(MODEL_SRCS) dv/model/model_tests.cpp > $@.log 2>&1 || { cat $@.log; rm -f $@; }

$(BUILD)/model/model_loop: $(MODEL_SRCS) dv/harness/model_loop.cpp dv/harness/onu_population.cpp \
	$(wildcard dv/model/*.h dv/harness/*.h)
	@mkdir -p $(dir $@)
	@echo "  build the model loop"
	@$(CXX) $(MODEL_CXXFLAGS) -o $@ $(MODEL_SRCS) dv/harness/model_loop.cpp dv/harness/onu_population.cpp \
	  > $@.log 2>&1 || { cat $@.log; rm -f $@; }

# Coverage instrumentation of the unit testbenches, whose runs under Verilator
# are the coverage runs as well
COV_FLAGS := --coverage-line --coverage-user

# A build that fails leaves no binary, so its tests fail and the others still run
UNIT_BINS := $(foreach n,$(UNIT_NAMES),$(BUILD)/unit/$(n)/vl/sim)
$(UNIT_BINS): $(BUILD)/unit/%/vl/sim: $(SOURCES)
	@mkdir -p $(dir $@)
	@echo "  build tb_$* with Verilator"
	@rm -f $@
	+@$(call timed,$(dir $@)build.cpu) sh -c '$(VERILATOR) --cc --exe --main --timing $(VL_FLAGS) \
	  $(COV_FLAGS) --Mdir $(dir $@) -o sim -F dv/unit/$*/tb.f --top-module tb_$* \
	  && $(call VL_MAKE,$(dir $@),Vtb_$*) $(call unit_opt,$*)' \
	  > $(dir $@)build.log 2>&1 || echo "  build of tb_$* failed, see $(dir $@)build.log"

MODEL_CXXFLAGS := -O2 -std=c++17 -Wall -Idv/model -Idv/harness

# Verilator options of one parameter set
# $(call harness_flags,set)
harness_flags = --cc --exe $(VL_FLAGS) --top-module $(TOP) \
	-F $(TOP_F) -F $(MACRO_F) -F $(CHECKERS_F) -o eld_harness \
	-GNUM_PORTS=$(word 1,$(HARNESS_PARAMS_$(1))) -GONUS_PER_PORT=$(word 2,$(HARNESS_PARAMS_$(1))) \
	-GALLOCS_PER_PORT=$(word 3,$(HARNESS_PARAMS_$(1))) \
	-CFLAGS "-std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/harness \
	-DELD_NUM_PORTS=$(word 1,$(HARNESS_PARAMS_$(1))) -DELD_ONUS_PER_PORT=$(word 2,$(HARNESS_PARAMS_$(1))) \
	-DELD_ALLOCS_PER_PORT=$(word 3,$(HARNESS_PARAMS_$(1)))"

# Remove the objects of a build folder that were compiled under other options,
# which make would otherwise link, and note the options
# $(call fresh_objects,folder,options)
fresh_objects = options='$(2)'; [ "$$(cat $(1)options 2> /dev/null)" = "$$options" ] \
	|| rm -f $(1)*.o $(1)*.a $(1)*.gch; echo "$$options" > $(1)options

HARNESS_VL := $(foreach s,$(HARNESS_SETS),$(BUILD)/harness/$(s)-vl/eld_harness)
HARNESS_SIM := $(foreach s,$(HARNESS_SETS),$(BUILD)/harness/$(s)-sim/eld_harness)

$(HARNESS_VL): $(BUILD)/harness/%-vl/eld_harness: $(SOURCES)
	@mkdir -p $(dir $@)
	@echo "  build the $* harness with Verilator"
	@rm -f $@
	@$(call fresh_objects,$(dir $@),$(HARNESS_COMPILE))
	+@$(call timed,$(dir $@)build.cpu) sh -c '$(VERILATOR) $(call harness_flags,$*) \
	  --Mdir $(dir $@) $(HARNESS_SRCS) && $(call VL_MAKE,$(dir $@),V$(TOP)) $(HARNESS_OPT)' \
	  > $(dir $@)build.log 2>&1 || echo "  harness build failed, see $(dir $@)build.log"

$(HARNESS_SIM): $(BUILD)/harness/%-sim/eld_harness: $(SOURCES)
	@mkdir -p $(dir $@)
	@echo "  build the $* harness with the simulator"
	@rm -f $@
	@$(call fresh_objects,$(dir $@),$(SIM_HARNESS_OPT))
	+@$(call timed,$(dir $@)build.cpu) sh -c '$(SIM_VERILATE) $(call harness_flags,$*) \
	  --Mdir $(dir $@) $(HARNESS_SRCS) && $(call VL_MAKE,$(dir $@),V$(TOP)) $(SIM_HARNESS_OPT)' \
	  > $(dir $@)build.log 2>&1 || echo "  harness build failed, see $(dir $@)build.log"

# Coverage

COV_MIN := 90
COV_EXCLUSIONS := dv/coverage/exclusions
VERILATOR_COVERAGE ?= verilator_coverage

# Line and branch coverage is counted over the unit tests. A harness built with
# coverage took its runs a quarter longer, and the unit tests alone pass the
# minimum by far (see the README). The test plan's
# cover points are counted in the logs of the min-set runs. Known failures are left
# out, because a failed run leaves no coverage file.
COV_TOP_TESTS := $(foreach t,$(TOP_TESTS),$(if $(filter min,$(call top_set,$(t))),\
	$(if $(filter $(KNOWN_FAILING),top-$(t)-vl),,$(t))))

COV_UNIT_TESTS := $(foreach t,$(UNIT_TESTS),$(if $(filter $(KNOWN_FAILING),unit-$(t)-vl),,$(t)))

COV_IDS := $(patsubst %,unit-%-vl,$(COV_UNIT_TESTS))
COV_DATS := $(patsubst %,$(COV)/%.dat,$(COV_IDS))

# The coverage scripts do not go into any build
COV_SOURCES := $(filter-out dv/coverage/%,$(SOURCES))

.PHONY: coverage-runs coverage-report

# The coverage runs are the Verilator runs of make test, so make ci runs each once
coverage:
	@mkdir -p $(COV)
	@touch $(COV)/started
	@$(MAKE) --no-print-directory -k coverage-runs || true
	@$(MAKE) --no-print-directory coverage-report

coverage-runs: $(COV)/reference.dat $(addprefix test-,$(COV_IDS) $(patsubst %,top-%-vl,$(COV_TOP_TESTS)))

# Every run must have left its coverage file, and the RTL must not have changed
# since the runs started. Both checks run, so that one failing still shows the
# other's figures.
coverage-report: $(COV_EXCLUSIONS)
	@rm -f $(COV)/summary.txt $(COV)/cover_points.txt $(COV)/merged.dat
	@missing=0; for file in $(COV)/reference.dat $(COV_DATS); do \
	  [ -s $$file ] || { echo "  no coverage file $$file"; missing=1; }; \
	done; \
	[ $$missing -eq 0 ] || { echo "make coverage: FAILED"; exit 1; }
	@[ -f $(COV)/started ] || { echo "no start stamp in $(COV)"; echo "make coverage: FAILED"; exit 1; }
	@changed="$$(find $(filter rtl/%,$(COV_SOURCES)) -newer $(COV)/started 2> /dev/null)"; \
	if [ -n "$$changed" ]; then echo "RTL changed during the run:" $$changed; \
	  echo "make coverage: FAILED"; exit 1; fi
	$(call logged,$(COV)/merge.log,merge $(words $(COV_DATS) reference) coverage files,\
	$(VERILATOR_COVERAGE) --write $(COV)/merged.dat $(COV)/reference.dat $(COV_DATS))
	@$(VERILATOR_COVERAGE) --annotate $(COV)/annotated --annotate-min 1 $(COV)/merged.dat > /dev/null
	@status=0; \
	python3 dv/coverage/summary.py $(COV)/merged.dat --exclusions $(COV_EXCLUSIONS) --macros $(MACRO_F) \
	  --minimum $(COV_MIN) --out $(COV)/summary.txt || status=1; \
	python3 dv/coverage/cover_points.py --specification doc/interface.rst --out $(COV)/cover_points.txt \
	  $(patsubst %,$(BUILD)/test/top-%-vl.log,$(COV_TOP_TESTS)) || status=1; \
	if [ $$status -ne 0 ]; then echo "make coverage: FAILED"; exit 1; fi; \
	echo "make coverage: passed"

# Every point of every module in rtl/ with a count of zero, so that code no test reaches
# counts as missed. The modules that nothing instantiates all become tops. The model is
# settled once at time 0 and its points written, and the counts are cleared because that
# settling runs the combinational blocks.
$(COV)/reference.dat: $(COV_SOURCES) dv/coverage/reference_main.cpp
	@mkdir -p $(COV)/reference
	@echo "  build every RTL module with coverage"
	+@{ $(VERILATOR) --cc --exe -Wno-fatal -Wno-MULTITOP $(COV_FLAGS) --Mdir $(COV)/reference \
	  --prefix Vreference -o reference +incdir+rtl/include +incdir+rtl/common $(shell find rtl -name '*.v') \
	  $(CURDIR)/dv/coverage/reference_main.cpp \
	  && $(call VL_MAKE,$(COV)/reference,Vreference) $(UNIT_OPT); } > $(COV)/reference/build.log 2>&1 \
	  || { tail -n 40 $(COV)/reference/build.log; echo "FAILED: coverage reference build"; exit 1; }
	$(call logged,$(COV)/reference/run.log,write the reference points,\
	$(COV)/reference/reference +verilator+coverage+file+$(COV)/reference/run.dat)
	@sed -E "s/' [0-9]+$$/' 0/" $(COV)/reference/run.dat > $@

# Formal proofs, one SymbiYosys task each

FORMAL_TASKS := map_builder.prove map_builder.cover err_record.prove err_record.cover async_fifo.prove async_fifo.cover hint_admit.prove hint_admit.cover
FORMAL_TIMEOUT ?= 1200
FORMAL_IDS := $(addprefix formal-,$(FORMAL_TASKS))
.PHONY: formal $(FORMAL_IDS)

formal: $(FORMAL_IDS)

# Only a proved or fully covered task passes
$(FORMAL_IDS): formal-%:
	@mkdir -p $(BUILD)/formal
	@echo "  run   $*"
	@(cd dv/formal && timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(CURDIR)/$(BUILD)/formal/$* \
	  $(basename $*).sby $(patsubst .%,%,$(suffix $*))) > $(BUILD)/formal/$*.log 2>&1 \
	  && grep -q '^PASS' $(BUILD)/formal/$*/status \
	  || { tail -n 20 $(BUILD)/formal/$*.log; echo "FAILED: $*, see $(BUILD)/formal/$*.log"; exit 1; }
	@echo "  PASS  $*"

# Mutants

# Units whose share of the mutant table has been drawn, each added in the landing
# where its own unit tests first pass
MUTANT_UNITS += common
MUTANT_UNITS += map
MUTANT_UNITS += err
MUTANT_UNITS += regs
MUTANT_UNITS += up
MUTANT_UNITS += frame
MUTANT_UNITS += dba
MUTANT_UNITS += table
MUTANT_UNITS += sup
MUTANT_UNITS += ingest
MUTANT_UNITS += rng
MUTANT_TIMEOUT ?= 600
.PHONY: mutants mutants-table mutants-table-changed

mutants-table:
	python3 dv/mutants/draw.py --units $(MUTANT_UNITS) --tests $(UNIT_NAMES)

# Later draws add rows on the lines that a change made, here those since release 1.0
MUTANT_BASE ?= da4455b
MUTANT_COUNT ?= 10
mutants-table-changed:
	python3 dv/mutants/draw.py --changed $(MUTANT_BASE) --count $(MUTANT_COUNT) --tests $(UNIT_NAMES)

mutants:
	python3 dv/mutants/run.py --timeout $(MUTANT_TIMEOUT)

# Synthesis

synth: export SYNTH_TOP := $(TOP)
synth: export SYNTH_FILELIST := $(TOP_F)
synth: export SYNTH_SDC := $(SDC)
synth: export SYNTH_LIBS := $(CELL_LIBS) $(patsubst %,$(LIB_DIR)/%.lib,$(MACROS))
synth: export SYNTH_DONT_USE := $(DONT_USE)
synth: export SYNTH_OUT := $(BUILD)/synth
synth: export SYNTH_THREADS := $(JOBS)
synth:
	@[ -d "$(PLATFORM_DIR)" ] || { echo "ASAP7 platform not found: set FLOW_HOME or PLATFORM_DIR" >&2; exit 1; }
	@$(SYNTH_RUN_FULL)

# Layout, sign-off and gate-level runs, outside CI

# Parameter sets that are laid out, each with its LAYOUT_PARAMS_<set>
LAYOUT_SETS ?= min
LAYOUT_PARAMS_min := $(HARNESS_PARAMS_min)
LAYOUT_CORES ?= 3
LAYOUT := $(BUILD)/pnr
LAYOUT_CONFIG := $(CURDIR)/syn/config.mk
layout_params = NUM_PORTS=$(word 1,$(LAYOUT_PARAMS_$(1))) ONUS_PER_PORT=$(word 2,$(LAYOUT_PARAMS_$(1))) \
	ALLOCS_PER_PORT=$(word 3,$(LAYOUT_PARAMS_$(1)))
layout_reports = $(LAYOUT)/$(1)/flow/reports/asap7/eld_top_$(1)/base
layout_results = $(LAYOUT)/$(1)/flow/results/asap7/eld_top_$(1)/base
layout_logs = $(LAYOUT)/$(1)/flow/logs/asap7/eld_top_$(1)/base

.PHONY: pnr $(addprefix pnr-block-,$(LAYOUT_SETS))

pnr: $(addprefix pnr-block-,$(LAYOUT_SETS))

# Synthesize a reduced set, keeping the stages that guide the equivalence check.
# Its slack is not checked here, because the netlist is timed without the
# buffers that layout adds, and the layout's own timing decides.
$(LAYOUT)/%/synth/eld_top.v: $(filter rtl/%,$(SOURCES)) $(SDC)
	@[ -d "$(PLATFORM_DIR)" ] || { echo "ASAP7 platform not found: set FLOW_HOME or PLATFORM_DIR" >&2; exit 1; }
	@SYNTH_TOP=$(TOP) SYNTH_FILELIST=$(TOP_F) SYNTH_SDC=$(SDC) \
	  SYNTH_LIBS="$(CELL_LIBS) $(patsubst %,$(LIB_DIR)/%.lib,$(MACROS))" SYNTH_DONT_USE="$(DONT_USE)" \
	  SYNTH_OUT=$(LAYOUT)/$*/synth SYNTH_THREADS=$(LAYOUT_CORES) SYNTH_PARAMS="$(call layout_params,$*)" \
	  SYNTH_CHECK_SLACK=0 SYNTH_STAGES=$(LAYOUT)/$*/synth/stages $(SYNTH_RUN) || { rm -f $@; exit 1; }

# Place and route a set from its netlist, then check the flow's reports
$(addprefix pnr-block-,$(LAYOUT_SETS)): pnr-block-%: $(LAYOUT)/%/synth/eld_top.v
	@rm -rf $(LAYOUT)/$*/flow
	@mkdir -p $(LAYOUT)/$*/flow
	@echo "  lay out eld_top ($(call layout_params,$*)) on $(LAYOUT_CORES) cores, log in $(LAYOUT)/$*/flow.log"
	@start=$$(date +%s); \
	$(call LAYOUT_RUN,$(LAYOUT)/$*/flow,$(LAYOUT_CONFIG),PNR_NAME=eld_top_$* \
	  PNR_NETLIST=$(CURDIR)/$(LAYOUT)/$*/synth/eld_top.v NUM_CORES=$(LAYOUT_CORES)) \
	  > $(LAYOUT)/$*/flow.log 2>&1; status=$$?; \
	echo "  layout took $$(( ($$(date +%s) - start) / 60 )) minutes"; \
	[ $$status -eq 0 ] || { tail -n 30 $(LAYOUT)/$*/flow.log; echo "  the flow stopped, see $(LAYOUT)/$*/flow.log"; }; \
	python3 syn/pnr_check.py --reports $(call layout_reports,$*) --logs $(call layout_logs,$*) \
	  --out $(LAYOUT)/$*/signoff.txt && [ $$status -eq 0 ] || { echo "FAILED: layout of $*"; exit 1; }

# Prove each routed netlist equal to the RTL of its set
.PHONY: pnr-eq $(addprefix pnr-eq-,$(LAYOUT_SETS))

pnr-eq: $(addprefix pnr-eq-,$(LAYOUT_SETS))

# The final netlist is taken where the flow finished, else the one written
# right after detailed routing
$(addprefix pnr-eq-,$(LAYOUT_SETS)): pnr-eq-%:
	@netlist=$(call layout_results,$*)/6_final.v; \
	[ -f $$netlist ] || netlist=$(call layout_results,$*)/5_route.v; \
	[ -f $$netlist ] || { echo "no routed netlist of $*: run make pnr first" >&2; exit 1; }; \
	echo "  prove $$netlist"; \
	start=$$(date +%s); \
	EQUIV_TOP=$(TOP) EQUIV_FILELIST=$(TOP_F) EQUIV_PARAMS="$(call layout_params,$*)" \
	  EQUIV_LIBS="$(CELL_LIBS) $(patsubst %,$(LIB_DIR)/%.lib,$(MACROS))" \
	  EQUIV_NETLIST=$$netlist EQUIV_STAGES=$(LAYOUT)/$*/synth/stages \
	  EQUIV_CLOCKS="clk line_clk" EQUIV_OUT=$(LAYOUT)/$*/equiv EQUIV_THREADS=$(LAYOUT_CORES) \
	  $(EQUIV_RUN); status=$$?; \
	echo "  equivalence of $* took $$(( ($$(date +%s) - start) / 60 )) minutes"; exit $$status

# Prove one module of the RTL equal, both ways, to its RTL at an earlier revision,
# at each shipped build, as after a refactor that must not change behaviour
RTL_EQ := $(BUILD)/rtl_eq
.PHONY: rtl-eq

rtl-eq:
	@[ -n "$(RTL_EQ_TOP)" ] && [ -n "$(RTL_EQ_BASE)" ] || { echo "set RTL_EQ_TOP and RTL_EQ_BASE" >&2; exit 1; }
	@[ -d "$(PLATFORM_DIR)" ] || { echo "ASAP7 platform not found: set FLOW_HOME or PLATFORM_DIR" >&2; exit 1; }
	@rm -rf $(RTL_EQ)/$(RTL_EQ_TOP)
	@mkdir -p $(RTL_EQ)/$(RTL_EQ_TOP)/base
	@git archive $(RTL_EQ_BASE) rtl | tar -x -C $(RTL_EQ)/$(RTL_EQ_TOP)/base
	@$(foreach build,$(BUILDS),\
	  RTL_EQ_TOP=$(RTL_EQ_TOP) RTL_EQ_BASE_FILELIST=$(RTL_EQ)/$(RTL_EQ_TOP)/base/$(TOP_F) \
	  RTL_EQ_FILELIST=$(TOP_F) RTL_EQ_LIBS="$(CELL_LIBS) $(patsubst %,$(LIB_DIR)/%.lib,$(MACROS))" \
	  RTL_EQ_DONT_USE="$(DONT_USE)" RTL_EQ_PARAMS="$(PARAMS_$(build))" RTL_EQ_OUT=$(RTL_EQ)/$(RTL_EQ_TOP)/$(build) \
	  RTL_EQ_THREADS=2 $(EQUIV_RTL_RUN) || { echo "FAILED: $(RTL_EQ_TOP) at the $(build) build"; exit 1; };) \
	echo "  $(RTL_EQ_TOP) is equivalent to its RTL at $(RTL_EQ_BASE) at every build"

# Gate-level runs of the synthesized netlist of the min set, with the kit's cell
# models and the SRAM macro models
GATES := $(BUILD)/gates
GATES_NETLIST := $(LAYOUT)/min/synth/eld_top.v
GATES_TESTS := one_port.1
CELL_MODEL_DIR := $(PLATFORM_DIR)/verilog/stdcell
CELL_MODELS := $(addprefix $(CELL_MODEL_DIR)/asap7sc7p5t_, \
	AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v OA_RVT_TT_201020.v SIMPLE_RVT_TT_201020.v)

# The kit's flip-flops are tables, which only the four-state run reads, so the
# harness takes the flow's two-state flip-flops and the project's own set-reset cell.
CELL_MODELS_4STATE := $(CELL_MODELS) $(CELL_MODEL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v $(CELL_MODEL_DIR)/empty.v
CELL_MODELS_2STATE := $(CELL_MODELS) $(CELL_MODEL_DIR)/dff.v $(CELL_MODEL_DIR)/empty.v dv/gates/eld_gate_cells.v

.PHONY: gates-test gates-reset $(addprefix gates-test-,$(GATES_TESTS))

gates-test: $(addprefix gates-test-,$(GATES_TESTS))

# The harness is built in an empty folder each time, because objects of older
# harness sources were seen to be linked in after the headers changed.
$(GATES)/harness/eld_harness: $(GATES_NETLIST) $(MACRO_MODELS) dv/gates/eld_gate_cells.v $(HARNESS_SRCS) \
	$(wildcard dv/harness/*.h dv/model/*.h)
	@rm -rf $(dir $@)
	@mkdir -p $(dir $@)
	@echo "  build the harness around the min netlist"
	@start=$$(date +%s); \
	$(SIM_VERILATE) --cc --exe --build -Wno-fatal --x-assign unique --x-initial unique --timescale 1ns/1ps \
	  --build-jobs $(JOBS) --top-module $(TOP) -o eld_harness --Mdir $(dir $@) \
	  -CFLAGS "-O1 -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/harness \
	  -DELD_NUM_PORTS=$(word 1,$(HARNESS_PARAMS_min)) -DELD_ONUS_PER_PORT=$(word 2,$(HARNESS_PARAMS_min)) \
	  -DELD_ALLOCS_PER_PORT=$(word 3,$(HARNESS_PARAMS_min))" \
	  $(GATES_NETLIST) $(CELL_MODELS_2STATE) $(MACRO_MODELS) $(HARNESS_SRCS) > $(dir $@)build.log 2>&1 \
	  || { tail -n 30 $(dir $@)build.log; echo "FAILED: harness build, see $(dir $@)build.log"; exit 1; }; \
	echo "  harness built in $$(( ($$(date +%s) - start) / 60 )) minutes"

$(addprefix gates-test-,$(GATES_TESTS)): gates-test-%: $(GATES)/harness/eld_harness
	$(call run_test,gates-$*,$< +test=$(call test_name,$*) +seed=$(call test_seed,$*) $(call VL_RUN_ARGS,$(call test_seed,$*)))

# Hold both resets from an unknown start, release them and check the outputs
gates-reset: $(GATES_NETLIST)
	$(call run_test,gates-reset,$(call SIM_RUN_GATES,dv/gates/tb_gates_reset.sv $(GATES_NETLIST) \
	  $(CELL_MODELS_4STATE) $(MACRO_MODELS),tb_gates_reset,+incdir+rtl/include))
