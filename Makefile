# =============================================================================
# Makefile : lint, test, coverage and elaboration of the block
# =============================================================================

SHELL           := /bin/bash
.SHELLFLAGS     := -o pipefail -c
BUILD           := build
JOBS            ?= $(shell nproc)
SEED            ?= 1
TEST_TIMEOUT    ?= 1800
TEST_WALL_LIMIT ?= 5400
VL_BUILD_JOBS   ?= 2
BUILDS          := jm_top jm_top_proof

.DEFAULT_GOAL := all

include tools/tools.mk
include tools/synth.mk
-include dv/murphi/model.mk
-include dv/formal/formal.mk
-include dv/mutants/mutants.mk

.PHONY: all lint test test-results test-summary test-seeds seeds-summary elab coverage ci ci-results \
        clean FORCE

# Build status files are kept for the next run to read
.SECONDARY:
all: lint test elab

# =============================================================================
# Lint
# =============================================================================

# slang waivers: parameterized code casts to a parameter width that equals
# the source width in some configurations (useless-cast), and unique cases
# keep a default so that an unexpected value still has a defined outcome
# (case-redundant-default).
VERILATOR_LINT := verilator --lint-only -Wall rtl/lint_waivers.vlt
SLANG_LINT     := slang --quiet -Wextra -Wno-useless-cast -Wno-case-redundant-default -Werror

lint:
	@status=0; \
	for build in $(BUILDS); do \
	  echo "lint: verilator $$build"; \
	  $(VERILATOR_LINT) -f rtl/$$build.f --top-module $$build || status=1; \
	  echo "lint: slang $$build"; \
	  $(SLANG_LINT) -f rtl/$$build.f --top $$build || status=1; \
	done; \
	exit $$status

# =============================================================================
# Tests
# =============================================================================

# Test names are unit/<unit> for dv/unit/<unit>/tb.f (top tb_<unit>) and
# top/<name> for dv/top/tb.f (top tb_top, run with +TEST=<name>). A missing
# list becomes a failing entry of its own so that it cannot pass unseen.
read_list   = $(shell sed -e 's/#.*//' $(1))
UNIT_LIST   := dv/unit/tests.txt
TOP_LIST    := dv/top/tests.txt
KNOWN_LIST  := dv/known_issues.txt

# $(call known_issue,NAME) succeeds when NAME heads a line of the known issues
known_issue = { [ -f $(KNOWN_LIST) ] && sed -e 's/:.*//' -e 's/[[:space:]]//g' $(KNOWN_LIST) | grep -qxF -e "$(1)"; }
UNIT_TESTS  := $(if $(wildcard $(UNIT_LIST)),$(addprefix unit/,$(call read_list,$(UNIT_LIST))),list/unit)
TOP_TESTS   := $(if $(wildcard $(TOP_LIST)),$(addprefix top/,$(call read_list,$(TOP_LIST))),list/top)
TESTS       := $(UNIT_TESTS) $(TOP_TESTS)
SIMULATORS  := verilator sim
RESULTS     := $(foreach simulator,$(SIMULATORS),$(TESTS:%=$(BUILD)/results/$(simulator)/%.result))

# Testbench code is not linted here, so Verilator's lint and style warnings
# are off in test builds. make lint holds the RTL to them. Every other
# warning stops the build. The RTL sets no time unit, so the testbench's own
# 1 ns / 1 ps is the default for it.
VERILATOR_FLAGS := --timing --assert --x-initial unique --timescale 1ns/1ps \
                   -Wno-lint -Wno-style rtl/lint_waivers.vlt
VERILATOR_TEST  := verilator --binary $(VERILATOR_FLAGS) -j $(VL_BUILD_JOBS)
VERILATOR_RUN   := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# make test builds with line, branch and cover-point coverage, so that
# make coverage only merges what the runs left (COVERAGE=0 builds without).
# The cover points are bound into the top-level build. Verilator writes C++
# only, in files and functions small enough to compile in parallel, and its
# makefile runs under this make's job slots, one compiler a file.
COVERAGE       ?= 1
COVER_DIR      := $(BUILD)/coverage
COVER_FLAGS    := --coverage-line --coverage-user dv/cover/coverage.vlt
COVER_POINTS   := $(if $(filter 1,$(COVERAGE)),dv/cover/cover.f)
COVER_WAIVERS  := dv/cover/waivers.txt
VERILATOR_CC   := verilator --cc --exe --prefix Vtb $(VERILATOR_FLAGS) \
                  --output-split 20000 --output-split-cfuncs 3000 \
                  $(if $(filter 1,$(COVERAGE)),$(COVER_FLAGS)) \
                  $(CURDIR)/dv/cover/jm_sim_main.cpp
COVER_RUN       = +verilator+coverage+file+$(1)/coverage.dat

# Every model compiles the same run-time library of Verilator, so the
# compiler cache keeps one copy of it for the whole run. The cache lives in
# the build folder and takes the dependencies from the compiler's own output,
# so a file that misses costs no extra preprocessor pass.
CCACHE         := $(shell command -v ccache)
VERILATOR_MAKE ?= $(if $(CCACHE),OBJCACHE=ccache)
export CCACHE_DIR    := $(abspath $(BUILD))/ccache
export CCACHE_DEPEND := 1

# $(call limited,CPU,WALL) heads a command. Every process of the command may
# use CPU seconds of processor time, and the whole command WALL seconds. The
# processor-time limit holds whatever else the machine runs, and the
# wall-clock limit only catches a run that hangs without computing. A process
# over its processor time gets SIGXCPU (exit 152), and SIGKILL ten seconds
# later. A SIGKILL (exit 137) may also come from the wall-clock limit or from
# outside, such as the kernel when memory runs out.
limited = ulimit -c 0 && ulimit -t $$(( $(1) + 10 )) && ulimit -S -t $(1) && \
          timeout --kill-after=10 $(2)

# $(timed) heads a command in braces, and the braces' standard error gets the
# command's wall-clock, user and system seconds on its last line
timed = TIMEFORMAT='%R %U %S'; time

# Verdict of one run from its log and exit code
define judge
if [ $$code -eq 124 ]; then echo "FAIL: timed out after $(TEST_WALL_LIMIT) s"; \
elif [ $$code -eq 152 ]; then echo "FAIL: over $(TEST_TIMEOUT) s of processor time"; \
elif [ $$code -eq 137 ]; then echo "FAIL: killed, by a time limit or from outside"; \
elif grep -q '^FAIL' $$log; then grep -m1 '^FAIL' $$log; \
elif [ $$code -ne 0 ]; then echo "FAIL: exit code $$code"; \
elif grep -qx '[[:space:]]*PASS[[:space:]]*' $$log; then echo PASS; \
else echo "FAIL: no PASS line"; fi
endef

# $(call run_test,RESULT,RUN_DIR,COMMAND)
define run_test
mkdir -p $(2); \
log=$(2)/run.log; \
{ $(timed) ( $(call limited,$(TEST_TIMEOUT),$(TEST_WALL_LIMIT)) $(3) > $$log 2>&1 ); } 2> $(2)/time; code=$$?; \
{ $(judge); } > $(1)
endef

# $(call verilator_build,STATUS,FILE_LIST,TOP,EXTRA_FILE_LIST)
define verilator_build
+@mkdir -p $(dir $(1)); \
log=$(dir $(1))build.log; \
if [ ! -f $(2) ]; then echo "FAIL: $(2) missing" > $(1); \
elif { $(timed) { $(VERILATOR_CC) -f $(2) $(if $(4),-f $(4)) --top-module $(3) -Mdir $(dir $(1))obj \
                  && $(MAKE) --no-print-directory -C $(dir $(1))obj -f Vtb.mk $(VERILATOR_MAKE); } > $$log 2>&1; } \
       2> $(dir $(1))build.time; then \
  echo ok > $(1); \
else echo "FAIL: build failed, see $$log" > $(1); fi
endef

# $(call checked,STATUS,RESULT) ends the recipe line early, with the status as
# the result, unless the build behind STATUS is good.
define checked
mkdir -p $(dir $(2)); \
if [ "$$(cat $(1))" != ok ]; then cat $(1) > $(2); exit 0; fi
endef

# $(call listed,FILE_LIST,RESULT) ends the recipe line early, with a failing
# result, when FILE_LIST is missing. The check runs in the recipe of the test
# instead of a job of its own, so that a long test starts in the first slots
# of make -j.
define listed
mkdir -p $(dir $(2)); \
if [ ! -f $(1) ]; then echo "FAIL: $(1) missing" > $(2); exit 0; fi
endef

UNIT_VL  = $(BUILD)/verilator/unit/$*
TOP_VL   = $(BUILD)/verilator/top
UNIT_SIM = $(BUILD)/sim/unit/$*
TOP_SIM  = $(BUILD)/sim/top/$*

$(BUILD)/verilator/unit/%/build.status: FORCE
	$(call verilator_build,$@,dv/unit/$*/tb.f,tb_$*)

$(BUILD)/verilator/top/build.status: FORCE
	$(call verilator_build,$@,dv/top/tb.f,tb_top,$(COVER_POINTS))

$(BUILD)/results/verilator/unit/%.result: $(BUILD)/verilator/unit/%/build.status
	@rm -f $(UNIT_VL)/coverage.dat; \
	$(call checked,$<,$@); \
	$(call run_test,$@,$(UNIT_VL),$(UNIT_VL)/obj/Vtb $(VERILATOR_RUN) $(call COVER_RUN,$(UNIT_VL)) +OUTDIR=$(UNIT_VL))

$(BUILD)/results/verilator/top/%.result: $(BUILD)/verilator/top/build.status
	@rm -f $(TOP_VL)/$*/coverage.dat; \
	$(call checked,$<,$@); \
	$(call run_test,$@,$(TOP_VL)/$*,$(TOP_VL)/obj/Vtb $(VERILATOR_RUN) $(call COVER_RUN,$(TOP_VL)/$*) +TEST=$* +SEED=$(SEED) +OUTDIR=$(TOP_VL)/$*)

$(BUILD)/results/sim/unit/%.result: FORCE
	@$(call listed,dv/unit/$*/tb.f,$@); \
	$(call run_test,$@,$(UNIT_SIM),$(call sim_run,dv/unit/$*/tb.f,tb_$*,+OUTDIR=$(UNIT_SIM)))

$(BUILD)/results/sim/top/%.result: FORCE
	@$(call listed,dv/top/tb.f,$@); \
	$(call run_test,$@,$(TOP_SIM),$(call sim_run,dv/top/tb.f,tb_top,+TEST=$* +SEED=$(SEED) +OUTDIR=$(TOP_SIM)))

$(BUILD)/results/%/list/unit.result:
	@mkdir -p $(dir $@); echo "FAIL: $(UNIT_LIST) missing" > $@

$(BUILD)/results/%/list/top.result:
	@mkdir -p $(dir $@); echo "FAIL: $(TOP_LIST) missing" > $@

# Start order under make -j: the top-level build, the longest top-level tests,
# the other top-level tests, the unit builds and the unit tests, so that no
# long run is left to run alone at the end. The summary keeps the order of
# the lists.
TOP_LONG    := insert_curve reset_mid_frame aging fill_reorder target_capture
LONG_TESTS  := $(foreach test,$(TOP_LONG),$(filter top/$(test),$(TESTS)))
LONG_FIRST  := $(foreach simulator,$(SIMULATORS),$(LONG_TESTS:%=$(BUILD)/results/$(simulator)/%.result))
TOP_RESULTS := $(foreach simulator,sim verilator,$(filter $(BUILD)/results/$(simulator)/top/%,$(RESULTS)))
VL_BUILDS   := $(patsubst unit/%,$(BUILD)/verilator/unit/%/build.status,$(filter unit/%,$(TESTS)))

test-results: $(if $(filter top/%,$(TESTS)),$(BUILD)/verilator/top/build.status) $(LONG_FIRST) \
              $(filter-out $(LONG_FIRST),$(TOP_RESULTS)) $(VL_BUILDS) \
              $(filter-out $(LONG_FIRST) $(TOP_RESULTS),$(RESULTS))

test:
	@rm -rf $(BUILD)/results
	@$(MAKE) --no-print-directory -j$(JOBS) --output-sync=target test-results
	@$(MAKE) --no-print-directory test-summary

# Known issues are run and reported, and fail no build
test-summary:
	@passed=0; failed=0; known=0; \
	for test in $(TESTS); do \
	  for simulator in $(SIMULATORS); do \
	    verdict=$$(cat $(BUILD)/results/$$simulator/$$test.result 2>/dev/null || echo "FAIL: no result"); \
	    listed=no; \
	    if $(call known_issue,$$test) || $(call known_issue,$${test#*/}); then listed=yes; fi; \
	    if [ "$$verdict" = PASS ]; then \
	      passed=$$((passed + 1)); note=""; \
	      [ $$listed = yes ] && note=" (listed as a known issue)"; \
	      printf '%-4s  %-9s  %s%s\n' PASS $$simulator $$test "$$note"; \
	    else \
	      failed=$$((failed + 1)); note=""; \
	      if [ $$listed = yes ]; then known=$$((known + 1)); note=" (known issue)"; fi; \
	      printf '%-4s  %-9s  %s: %s%s\n' FAIL $$simulator $$test "$${verdict#FAIL: }" "$$note"; \
	    fi; \
	  done; \
	done; \
	echo "$$known of the failures are known issues"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq $$known ]

# =============================================================================
# Seeds
# =============================================================================

# make test-seeds runs every test of make test on each seed of SEEDS in both
# simulators, one seed after the other with SEED_JOBS jobs. A seed has a
# build folder of its own, so that make test's results stay, and shares the
# compiler cache and the simulator's compiled models. The Verilator models
# are built without coverage, which adds cover points but no check. A test
# that fails on one seed only is listed in the known issues as NAME@SEED.
# A seed's Verilator models, about 2 GB with their precompiled headers, are
# removed once its tests have run, and their build logs are kept.
SEEDS      ?= 1 2 3 4 5 6 7 8 9 10
SEED_JOBS  ?= 3
SEED_BUILD := $(BUILD)/seeds
SEED_MAKE   = $(MAKE) --no-print-directory BUILD=$(SEED_BUILD)/$(1) SEED=$(1) COVERAGE=0 \
              CCACHE_DIR=$(abspath $(BUILD))/ccache SIM_CACHE=$(abspath $(BUILD))/sim/cache

test-seeds:
	@mkdir -p $(SEED_BUILD); \
	for seed in $(SEEDS); do \
	  rm -rf $(SEED_BUILD)/$$seed/results; \
	  { $(timed) $(call SEED_MAKE,$$seed) -j$(SEED_JOBS) --output-sync=target test-results \
	      > $(SEED_BUILD)/$$seed.log 2>&1; } 2> $(SEED_BUILD)/$$seed.time; \
	  rm -rf $(SEED_BUILD)/$$seed/verilator/top/obj $(SEED_BUILD)/$$seed/verilator/unit/*/obj; \
	  $(MAKE) --no-print-directory seeds-summary SEEDS=$$seed; \
	done; \
	$(MAKE) --no-print-directory seeds-summary | tee $(SEED_BUILD)/summary.txt

# One line a seed and simulator, with the failing tests. A seed without
# results is reported as not run and fails the target.
seeds-summary:
	@status=0; \
	for seed in $(SEEDS); do \
	  for simulator in $(SIMULATORS); do \
	    if [ ! -d $(SEED_BUILD)/$$seed/results/$$simulator ]; then \
	      printf 'seed %-3s %-9s not run\n' $$seed $$simulator; status=1; continue; \
	    fi; \
	    passed=0; failed=0; names=""; \
	    for test in $(TESTS); do \
	      verdict=$$(cat $(SEED_BUILD)/$$seed/results/$$simulator/$$test.result 2>/dev/null || echo "FAIL: no result"); \
	      if [ "$$verdict" = PASS ]; then passed=$$((passed + 1)); continue; fi; \
	      failed=$$((failed + 1)); \
	      if $(call known_issue,$$test@$$seed) || $(call known_issue,$$test) || $(call known_issue,$${test#*/}); then \
	        names="$$names $$test (known issue)"; \
	      else names="$$names $$test"; status=1; fi; \
	    done; \
	    printf 'seed %-3s %-9s %d passed, %d failed%s\n' $$seed $$simulator $$passed $$failed "$${names:+:$$names}"; \
	  done; \
	done; \
	exit $$status

# =============================================================================
# Coverage
# =============================================================================

# Merges the data that the Verilator runs of make test left, and runs them
# first when there are no results. A test without data fails the target.
coverage:
	@start=$$(date +%s); \
	if [ ! -d $(BUILD)/results/verilator ]; then \
	  $(MAKE) --no-print-directory -j$(JOBS) --output-sync=target \
	    $(filter $(BUILD)/results/verilator/%,$(RESULTS)); \
	fi; \
	rm -rf $(COVER_DIR); mkdir -p $(COVER_DIR); \
	status=0; data=""; \
	for test in $(TESTS); do \
	  file=$(BUILD)/verilator/$$test/coverage.dat; \
	  if [ -f $$file ]; then data="$$data $$file"; else \
	    echo "coverage: no data from $$test ($$(cat $(BUILD)/results/verilator/$$test.result 2>/dev/null || echo not run))"; \
	    status=1; \
	  fi; \
	done; \
	if [ -z "$$data" ]; then echo "coverage: no data"; exit 1; fi; \
	verilator_coverage --write $(COVER_DIR)/coverage.dat $$data \
	  && verilator_coverage --write-info $(COVER_DIR)/coverage.info $(COVER_DIR)/coverage.dat \
	  && verilator_coverage --annotate $(COVER_DIR)/annotated $(COVER_DIR)/coverage.dat > /dev/null \
	  || status=1; \
	python3 dv/cover/jm_cover_report.py --info $(COVER_DIR)/coverage.info \
	  --dat $(COVER_DIR)/coverage.dat --waivers $(COVER_WAIVERS) --known $(KNOWN_LIST) \
	  | tee $(COVER_DIR)/report.txt || status=1; \
	echo "coverage: $$(( $$(date +%s) - start )) s"; \
	exit $$status

# =============================================================================
# CI
# =============================================================================

# make ci runs the six checks as one make -j with a job a core, over every
# build, test run, proof and mutant, so that no check takes cores from
# another. The proofs and the equivalence check ask this make for a core
# before each solver they add, and every run has a limit of processor time,
# so a run's verdict does not depend on what else runs beside it. CI_RESULTS
# lists the longest chains first: the top-level Verilator build with the
# longest tests behind it, the long simulator runs and the long proofs, then
# lint and elaboration, and coverage last. make starts the jobs that can run
# in that order, and a run that waits for a build joins the queue when the
# build ends. The output keeps the order of the checks, and every check runs
# whatever the others give.
CI_DIR      := $(BUILD)/ci
CI_JOBS     ?= $(JOBS)
FORMAL_LONG  = $(wordlist 1,4,$(FORMAL_PROOFS))
VL_RESULTS  := $(filter $(BUILD)/results/verilator/%,$(RESULTS))
long_of      = $(foreach test,$(TOP_LONG),$(filter %/top/$(test).result,$(1)))

CI_RESULTS := $(if $(filter top/%,$(TESTS)),$(BUILD)/verilator/top/build.status) \
              $(call long_of,$(RESULTS)) \
              $(FORMAL_LONG:%=$(FORMAL_BUILD)/results/proof/%.result) \
              $(CI_DIR)/lint.status $(CI_DIR)/elab.status \
              $(filter $(BUILD)/results/verilator/top/%,$(RESULTS)) \
              $(VL_BUILDS) \
              $(filter $(BUILD)/results/sim/top/%,$(RESULTS)) \
              $(FORMAL_RESULTS) \
              $(MUTANT_IDS:%=$(MUTANT_DIR)/%/result) \
              $(RESULTS) \
              $(CI_DIR)/coverage.status

ci-results: $(CI_RESULTS)

$(CI_DIR)/coverage.status: $(VL_RESULTS)

# Status and log of a check that runs as one job
$(CI_DIR)/%.status: FORCE
	@mkdir -p $(CI_DIR); \
	{ $(timed) $(MAKE) --no-print-directory $* > $(CI_DIR)/$*.log 2>&1; } 2> $(CI_DIR)/$*.time; \
	echo $$? > $@

# $(call check_times,NAME,FILES) prints the processor seconds of a check's
# jobs and the minutes from CI's start at which they began and ended
define check_times
for file in $(2); do [ -f $$file ] && echo "$$(stat -c %Y $$file) $$(tail -n 1 $$file)"; done \
  | awk -v name=$(1) -v zero=$$start ' \
      { end = $$1 - zero; begin = end - $$2; cpu += $$3 + $$4; jobs++; \
        if (jobs == 1 || begin < first) first = begin; if (end > last) last = end } \
      END { printf "ci: %-8s %4d jobs, %6.0f s of processor time, from minute %5.1f to %5.1f\n", \
                   name, jobs, cpu, first / 60, last / 60 }'
endef

ci:
	@rm -rf $(BUILD)/results $(FORMAL_BUILD)/results $(MUTANT_DIR) $(CI_DIR); \
	mkdir -p $(CI_DIR); start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -j$(CI_JOBS) -k ci-results > $(CI_DIR)/make.log 2>&1 \
	  || { status=1; tail -n 20 $(CI_DIR)/make.log; }; \
	for check in lint elab; do \
	  cat $(CI_DIR)/$$check.log; [ "$$(cat $(CI_DIR)/$$check.status)" = 0 ] || status=1; \
	done; \
	$(MAKE) --no-print-directory test-summary || status=1; \
	cat $(CI_DIR)/coverage.log; [ "$$(cat $(CI_DIR)/coverage.status)" = 0 ] || status=1; \
	$(MAKE) --no-print-directory formal-summary || status=1; \
	$(MAKE) --no-print-directory mutants-summary || status=1; \
	$(call check_times,lint,$(CI_DIR)/lint.time); \
	$(call check_times,elab,$(CI_DIR)/elab.time); \
	$(call check_times,test,$$(find $(BUILD)/verilator $(BUILD)/sim -name time -o -name build.time)); \
	$(call check_times,coverage,$(CI_DIR)/coverage.time); \
	$(call check_times,formal,$$(find $(FORMAL_BUILD) -name '*.time')); \
	$(call check_times,mutants,$$(find $(MUTANT_DIR) -name time -o -name eqy.time -o -name sby.time)); \
	echo "ci: $$(( $$(date +%s) - start )) s with $(CI_JOBS) jobs"; \
	exit $$status

# =============================================================================
# Synthesis lint
# =============================================================================

elab:
	@status=0; \
	for build in $(BUILDS); do \
	  echo "elab: $$build"; \
	  $(call elab_lint,$$build,rtl/$$build.f) || status=1; \
	done; \
	exit $$status

# =============================================================================
# Model checking
# =============================================================================

ifeq ($(wildcard dv/murphi/model.mk),)
.PHONY: model
model:
	@echo "model: dv/murphi/model.mk is missing" >&2; exit 1
endif

clean:
	rm -rf $(BUILD)
