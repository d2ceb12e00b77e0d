# =============================================================================
# synth.mk : gatesyn, laypnr and eqcheck commands of synth and pnr
# =============================================================================

include syn/pnr.mk

LAYPNR        := /usr/local/bin/laypnr
SYNTH_THREADS ?= 2
SYNTH_JOBS    ?= 2

.PHONY: synth synth-units synth-summary synth-block synth-block-summary pnr pnr-units pnr-layouts pnr-block \
        pnr-summary

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

# $(call gatesyn_run,TOP,OUT_DIR[,BLACK_BOXES[,PARAMETERS]])
define gatesyn_run
mkdir -p $(2); \
SYNTH_TOP=$(1) SYNTH_OUT=$(abspath $(2)) SYNTH_FILES="$(SYN_FILES)" SYNTH_BLACKBOXES="$(3)" \
SYNTH_PARAMETERS="$(4)" \
SYNTH_LIBS="$(SYN_STD_LIBS)" SYNTH_MACRO_LIBS="$(SYN_MACRO_LIBS)" \
SYNTH_DONT_USE="$(SYN_DONT_USE)" SYNTH_SDC=$(abspath $(SYN_SDC)) \
SYNTH_THREADS=$(SYNTH_THREADS) \
$(RUN_TIMED) -o $(2)/usage.txt gatesyn tools/synth.tcl > $(2)/synth.log 2>&1
endef

# Wall time and peak memory of one run, read by the summaries
RUN_TIMED := /usr/bin/time -f '%e s %M KB'

$(PNR_BUILD)/synth/%/status: $(SYN_FILES) $(SYN_CONSTRAINTS) tools/synth.tcl
	@echo "synth: $*"; mkdir -p $(dir $@); \
	if $(call gatesyn_run,$*,$(dir $@)); then echo ok; \
	else echo "FAIL: see $(dir $@)synth.log"; fi > $@

synth-units: $(SYN_UNITS:%=$(PNR_BUILD)/synth/%/status)

# Units laid out at the reduced size have a netlist of their own
$(PNR_BUILD)/synth_layout/%/status: $(SYN_FILES) $(SYN_CONSTRAINTS) tools/synth.tcl
	@echo "synth: $* at $(PNR_LAYOUT_CFG)"; mkdir -p $(dir $@); \
	if $(call gatesyn_run,$*,$(dir $@),,CFG=$(PNR_LAYOUT_CFG)); then echo ok; \
	else echo "FAIL: see $(dir $@)synth.log"; fi > $@

# Netlist folder of a laid-out unit
pnr_synth = $(PNR_BUILD)/$(if $(filter $(1),$(PNR_LAYOUT_UNITS)),synth_layout,synth)/$(1)

# One line a unit: cells, registers, area, macros, the estimate's slack,
# the worst setup slack of each path group, run time and peak memory, then
# the block report
synth:
	@$(MAKE) --no-print-directory -j$(SYNTH_JOBS) synth-units $(BLOCK_DIR)/glue/status
	@$(MAKE) --no-print-directory $(PNR_BUILD)/budgets.status
	@$(MAKE) --no-print-directory -j$(SYNTH_JOBS) synth-block
	@status=0; \
	[ "$$(cat $(PNR_BUILD)/budgets.status)" = ok ] || { echo "synth: FAIL port budgets"; status=1; }; \
	$(MAKE) --no-print-directory synth-summary || status=1; \
	$(MAKE) --no-print-directory synth-block-summary || status=1; \
	exit $$status

synth-summary:
	@status=0; summary=$(PNR_BUILD)/synth/summary.txt; \
	{ printf '%-12s %9s %9s %10s %6s %9s %9s %9s %9s %9s %7s %7s\n' unit cells registers area_um2 macros estimate \
	    in2reg reg2reg reg2out in2out seconds peak_mb; \
	for unit in $(SYN_UNITS); do \
	  dir=$(PNR_BUILD)/synth/$$unit; log=$$dir/synth.log; \
	  if [ "$$(cat $$dir/status 2>/dev/null)" != ok ]; then \
	    printf '%-12s FAIL: synthesis did not finish\n' $$unit; status=1; continue; fi; \
	  field() { sed -n "/^==== results/,/^====/s/^$$1 //p" $$log | head -1; }; \
	  group() { sed -n "/^==== group $$1/,/^====/{s/^Endpoint .*, slack //p}" $$log | head -1; }; \
	  estimate=$$(sed -n 's/.*FLOW-040.* the clock of [0-9]* ps is \(met with\|missed by\) \([0-9]*\) ps.*/\1 \2/p' $$log | \
	    awk '{print ($$1 == "met") ? $$3 : -$$3}'); \
	  macros=$$(grep -c '^ *fake[a-z0-9_]* ' $$dir/$$unit.v); \
	  read seconds kilobytes <<< "$$(awk '/ s .* KB$$/ {print $$1, $$3}' $$dir/usage.txt 2>/dev/null)"; \
	  printf '%-12s %9s %9s %10s %6s %9s %9s %9s %9s %9s %7s %7s\n' $$unit "$$(field cells)" "$$(field registers)" \
	    "$$(field area)" $$macros "$$estimate" "$$(group in2reg)" "$$(group reg2reg)" \
	    "$$(group reg2out)" "$$(group in2out)" "$${seconds:-none}" "$$(( $${kilobytes:-0} / 1024 ))"; \
	done; } > $$summary; \
	cat $$summary; exit $$status

# -----------------------------------------------------------------------------
# Block
# -----------------------------------------------------------------------------

# The top's own logic is synthesized with the units as black boxes and then
# joined with the unit netlists, so that each unit is synthesized once and
# the four engines share one netlist. OpenSTA times the joined netlist whole
# (syn/jm_block_timing.tcl), which takes about 14 GB.
BLOCK_DIR         := $(PNR_BUILD)/block
BLOCK_THREADS     ?= 6
BLOCK_RESET_CELLS := u_rst_sync.*

# $(call join_run,NETLISTS,OUT)
define join_run
awk -v netlists='$(1)' -v instances=$(BLOCK_DIR)/instances.txt -f syn/join_netlist.awk \
  $(BLOCK_DIR)/glue/jm_top.v > $(2).part 2> $(2).log && mv $(2).part $(2)
endef

$(BLOCK_DIR)/glue/status: $(SYN_FILES) $(SYN_CONSTRAINTS) tools/synth.tcl
	@echo "synth: jm_top with the units as black boxes"; mkdir -p $(dir $@); \
	if $(call gatesyn_run,jm_top,$(dir $@),$(SYN_UNITS)); then echo ok; \
	else echo "FAIL: see $(dir $@)synth.log"; fi > $@

# Port budgets of the connections between units, read from the top level's
# netlist and the units' declarations that gatesyn writes beside it
$(PNR_BUILD)/budgets.status: $(BLOCK_DIR)/glue/status $(BUDGET_TABLE) syn/check_budgets.py
	@echo "synth: port budgets between units"; log=$(PNR_BUILD)/budgets.log; \
	if [ "$$(cat $<)" != ok ]; then echo "FAIL: no top-level netlist"; \
	elif $(BUDGET_CHECK) --netlist $(BLOCK_DIR)/glue/jm_top.v --boxes $(BLOCK_DIR)/glue/jm_top.ref.v.boxes \
	     > $$log 2>&1; then echo ok; \
	else echo "FAIL: see $$log"; fi > $@; cat $$log

$(BLOCK_DIR)/join.status: $(BLOCK_DIR)/glue/status $(SYN_UNITS:%=$(PNR_BUILD)/synth/%/status) \
                          syn/join_netlist.awk
	@echo "synth: joining the block netlist"; rm -f $(BLOCK_DIR)/jm_top.v; \
	failed=$$(grep -L '^ok$$' $(filter %/status,$^)); \
	if [ -n "$$failed" ]; then echo "FAIL: no netlist from $$failed"; \
	elif $(call join_run,$(PNR_BUILD)/synth/%/%.v,$(BLOCK_DIR)/jm_top.v); then echo ok; \
	else echo "FAIL: see $(BLOCK_DIR)/jm_top.v.log"; fi > $@

# The script ends its log with a "done" section, which a Tcl error skips
$(BLOCK_DIR)/timing.status: $(BLOCK_DIR)/join.status syn/jm_block_timing.tcl syn/jm_block.sdc \
                            $(SYN_CONSTRAINTS)
	@echo "synth: timing of the block netlist"; log=$(BLOCK_DIR)/timing.log; \
	if [ "$$(cat $<)" != ok ]; then echo "FAIL: no block netlist"; \
	elif BLOCK_TOP=jm_top BLOCK_NETLIST=$(BLOCK_DIR)/jm_top.v BLOCK_LIBS="$(SYN_STD_LIBS)" \
	     BLOCK_MACRO_LIBS="$(SYN_MACRO_LIBS)" BLOCK_SDC=$(SYN_SDC) BLOCK_RESET_SDC=syn/jm_block.sdc \
	     BLOCK_RESET_CELLS='$(BLOCK_RESET_CELLS)' $(RUN_TIMED) -o $$log.usage \
	     sta -threads $(BLOCK_THREADS) -no_init -no_splash -exit syn/jm_block_timing.tcl > $$log 2>&1 && \
	     grep -q '^==== done' $$log; then echo ok; \
	else echo "FAIL: see $$log"; fi > $@

synth-block: $(BLOCK_DIR)/join.status $(BLOCK_DIR)/timing.status

# The block's figures and runs, then three lists from the timing log: the
# worst paths, the worst path of each pair of units with the number of its
# endpoints below zero, and the paths from the synchronized reset into
# logic. The target fails if a step did not run or a list is missing. The
# list of paths between units may be empty, when no endpoint within the
# timing script's slack limit has its worst path from another unit, but its
# section must be complete and hold nothing else.
synth-block-summary:
	@summary=$(BLOCK_DIR)/summary.txt; log=$(BLOCK_DIR)/timing.log; status=0; \
	for check in glue/status join.status timing.status; do \
	  if [ "$$(cat $(BLOCK_DIR)/$$check 2>/dev/null)" != ok ]; then \
	    echo "block: FAIL $$check: $$(cat $(BLOCK_DIR)/$$check 2>/dev/null || echo not run)"; status=1; fi; \
	done; [ $$status = 0 ] || exit 1; \
	field() { sed -n "/^==== results/,/^====/s/^$$1 //p" $$2 | head -1; }; \
	usage() { awk '/ s .* KB$$/ {print $$1, int($$3 / 1024)}' $$1; }; \
	table() { printf '%-24s %-24s %10s %6s  %s\n' from to slack levels 'startpoint -> endpoint'; \
	          awk '{printf "%-24s %-24s %10s %6s  %s -> %s\n", $$2, $$3, $$4, $$5, $$6, $$7}'; echo; }; \
	pairs() { printf '%-24s %-24s %10s %6s %8s  %s\n' from to slack levels failing 'startpoint -> endpoint'; \
	          awk '{key = $$2 " " $$3; if (!(key in worst) || $$4 + 0 < worst[key]) {worst[key] = $$4 + 0; line[key] = $$0} \
	                if ($$4 + 0 < 0) failing[key]++} \
	               END {for (key in line) {split(line[key], f, " "); \
	                 printf "%-24s %-24s %10s %6s %8d  %s -> %s\n", f[2], f[3], f[4], f[5], failing[key], f[6], f[7]}}' | \
	            sort -g -k3; echo; }; \
	{ cells=0; registers=0; area=0; macros=0; \
	  while read instance module; do \
	    unit=$(PNR_BUILD)/synth/$$module; \
	    cells=$$((cells + $$(field cells $$unit/synth.log))); \
	    registers=$$((registers + $$(field registers $$unit/synth.log))); \
	    area=$$(awk -v a=$$area -v b=$$(field area $$unit/synth.log) 'BEGIN {print a + b}'); \
	    macros=$$((macros + $$(grep -c '^ *fake[a-z0-9_]* ' $$unit/$$module.v))); \
	  done < $(BLOCK_DIR)/instances.txt; \
	  glue=$(BLOCK_DIR)/glue/synth.log; \
	  printf 'block cells %d registers %d area_um2 %.0f macros %d\n' \
	    $$((cells + $$(field cells $$glue))) $$((registers + $$(field registers $$glue))) \
	    $$(awk -v a=$$area -v b=$$(field area $$glue) 'BEGIN {print a + b}') $$macros; \
	  grep '^[wt]ns max' $$log | sed 's/^/block /'; \
	  for unit in $(SYN_UNITS); do usage $(PNR_BUILD)/synth/$$unit/usage.txt; done | \
	    awk '{wall += $$1; if ($$2 > peak) peak = $$2} \
	      END {printf "run synth %.0f s %d MB (sum of the units, largest unit)\n", wall, peak}'; \
	  echo "run top $$(usage $(BLOCK_DIR)/glue/usage.txt | awk '{print $$1, "s", $$2, "MB"}')"; \
	  echo "run timing $$(usage $$log.usage | awk '{print $$1, "s", $$2, "MB"}')"; \
	  echo; echo "Worst paths"; awk '$$1 == "worst" && NF == 7' $$log | head -10 | table; \
	  echo "Paths between units, the worst of each pair"; \
	  if grep -q '^between ' $$log; then awk '$$1 == "between" && NF == 7' $$log | pairs; \
	  else echo "none: no endpoint near the clock has its worst path from another unit"; echo; fi; \
	  echo "Synchronized reset into logic, not timed above"; awk '$$1 == "reset" && NF == 7' $$log | pairs; \
	} > $$summary; \
	cat $$summary; \
	for list in worst reset; do \
	  grep -q "^$$list [^ ]* [^ ]* [-0-9]" $$log || { echo "block: FAIL no $$list paths in $$log"; status=1; }; \
	done; \
	sed -n '/^==== between units/,/^==== done/p' $$log | grep -q '^==== done' || \
	  { echo "block: FAIL no complete list of paths between units in $$log"; status=1; }; \
	sed -n '/^==== between units/,/^==== done/p' $$log | grep -v '^====' | grep -qv '^between [^ ]* [^ ]* [-0-9]' && \
	  { echo "block: FAIL unparsed line among the paths between units in $$log"; status=1; }; \
	grep -q '^block wns max [-0-9]' $$summary || { echo "block: FAIL no worst slack in $$log"; status=1; }; \
	exit $$status

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------

# The stock flow on the laypnr router, from the netlist of synth. The flow's
# make is started clean, so that no setting of this Makefile leaks into it.
# Its copies of the netlist and SDC are passed with -o while they are as new
# as the netlist, since the flow would otherwise redo every stage.
# $(call flow_run,UNIT,TARGETS)
flow_run = cd $(PNR_BUILD)/layout/$(1) && keep=""; \
           for file in 1_2_yosys.v 1_2_yosys.sdc; do file=$$PWD/results/asap7/$(1)/base/$$file; \
             [ -f $$file ] && [ ! $$file -ot $(abspath $(call pnr_synth,$(1))/$(1).v) ] && keep="$$keep -o $$file"; \
           done; \
           env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
           $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile $$keep \
           DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) JM_TOP=$(1) \
           WORK_HOME=$(abspath $(PNR_BUILD)/layout/$(1)) \
           SYNTH_NETLIST_FILES=$(abspath $(call pnr_synth,$(1))/$(1).v) \
           OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) $(2)

PNR_CORES ?= 4

# Layout and sign-off inputs besides the netlist
PNR_SIGNOFF_INPUTS := syn/jm_port_clock.tcl syn/jm_ports.tcl syn/jm_top.sdc syn/port_budgets.txt
PNR_LAYOUT_INPUTS  := $(PNR_CONFIG) syn/macros.mk $(wildcard syn/jm_macro_*.tcl) $(PNR_SIGNOFF_INPUTS)

# The unit's folder is cleared first. A new run over an unchanged netlist
# would otherwise keep the old copies with -o, skip every stage and mark
# the old layout ok.
.SECONDEXPANSION:
$(PNR_BUILD)/layout/%/flow.status: $$(call pnr_synth,$$*)/status $(PNR_LAYOUT_INPUTS)
	@echo "pnr: layout of $*"; mkdir -p $(dir $@); \
	rm -rf $(addprefix $(dir $@),results logs objects reports); \
	if [ "$$(cat $<)" != ok ]; then echo "FAIL: synthesis failed"; \
	elif ( $(call flow_run,$*,$(PNR_TARGET)) ) > $(dir $@)flow.log 2>&1; then echo ok; \
	else echo "FAIL: see $(dir $@)flow.log"; fi > $@

# -----------------------------------------------------------------------------
# Equivalence of the routed netlist
# -----------------------------------------------------------------------------

# eqcheck wants its inputs one folder below the folder that it runs in, as
# real files, and a job file as gatesyn help ref describes. Only exit 0 passes.
PNR_RESULTS = $(PNR_BUILD)/layout/$(1)/results/asap7/$(1)/base
EQ_BUDGET  ?= 1800

define eqcheck_job
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$(1)'
verilog_design2_top: '$(1)'
liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach lib,$(SYN_STD_LIBS) $(SYN_MACRO_LIBS),'$(lib)'))]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/st']
budget_wall_s: $(EQ_BUDGET)
threads: $(PNR_CORES)
endef
comma := ,

$(PNR_BUILD)/equiv/%/status: $(PNR_BUILD)/layout/%/flow.status
	@echo "pnr: equivalence of $*"; dir=$(dir $@); rm -rf $$dir; mkdir -p $$dir/in; \
	if [ "$$(cat $<)" != ok ]; then echo "FAIL: no routed netlist" > $@; exit 0; fi; \
	synth=$(call pnr_synth,$*); \
	cp $$synth/$*.ref.v $$dir/in/ref.v; cp $$synth/$*.ref.v.boxes $$dir/in/ref.v.boxes; \
	cp -r $$synth/stages $$dir/in/st; cp $(call PNR_RESULTS,$*)/6_final.v $$dir/in/net.v; \
	printf '%s\n' "$(subst $(newline),\n,$(call eqcheck_job,$*))" | sed 's/\\n/\n/g' > $$dir/job.yaml; \
	cd $$dir && eqcheck --config job.yaml > eqcheck.log 2>&1; code=$$?; \
	if [ $$code -eq 0 ]; then echo ok; else echo "FAIL: eqcheck exit $$code, see $${dir}eqcheck.log"; fi > status
define newline


endef

# -----------------------------------------------------------------------------
# Routed checks at both corners
# -----------------------------------------------------------------------------

# The wiring check follows on the same database. It finds wires that leave
# a pin open or end dead, which the design rule check passes.
$(PNR_BUILD)/layout/%/signoff.log: $(PNR_BUILD)/layout/%/flow.status syn/jm_signoff.tcl $(PNR_SIGNOFF_INPUTS) \
                                   tools/wiring.tcl
	@echo "pnr: sign-off timing of $*"; \
	if [ "$$(cat $<)" != ok ]; then echo "signoff: FAIL no layout" > $@; exit 0; fi; \
	( $(call flow_run,$*,run RUN_SCRIPT=$(abspath syn/jm_signoff.tcl)) ) > $@ 2>&1 || \
	echo "signoff: FAIL exit $$?" >> $@; \
	WIRING_DB=$(call PNR_RESULTS,$*)/6_final.odb $(LAYPNR) -no_init -no_splash -exit tools/wiring.tcl >> $@ 2>&1 || \
	echo "signoff: FAIL wiring check exit $$?" >> $@

# -----------------------------------------------------------------------------
# Netlist simulation
# -----------------------------------------------------------------------------

# Verdict of a netlist run, whose only limit is the wall time of timeout.
# Exit 137 is then a kill from outside, most often the kernel's out-of-memory
# killer, which the test verdict would report as processor time.
# $(call gate_judge,SECONDS)
define gate_judge
if [ $$code -eq 124 ]; then echo "FAIL: timed out after $(1) s"; \
elif [ $$code -eq 137 ]; then echo "FAIL: killed by signal 9 (out of memory or stopped)"; \
else $(judge); fi
endef

# The testbenches pass CFG to the unit, so the netlist copy takes it too
CELL_MODELS := $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/, \
                 asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
                 asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v \
                 asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
GATE_SIM     = poppy sim --timescale 1ns/1ps -nospecify --threads 1 --seed $(SEED)

# Test and file list of a unit's netlist test. The unit testbench's
# list is taken whole but for the unit's own RTL, which the netlist stands
# in for. Its packages stay, and so do the other units that the testbench
# instantiates, which run as RTL.
unit_entry   = $(subst :, ,$(filter $(1):%,$(PNR_UNIT_TESTS)))
unit_test    = $(word 2,$(call unit_entry,$(1)))
unit_files   = $(filter-out $(filter-out %_pkg.sv,$(filter rtl/$(patsubst jm_%,%,$(1))/%,$(2))),$(2))

# Testbench files of a unit's netlist test, options left out
unit_list    = $(if $(call unit_test,$(1)),$(wildcard dv/unit/$(call unit_test,$(1))/tb.f))
unit_inputs  = $(if $(call unit_list,$(1)),$(call unit_list,$(1)) \
                 $(filter-out +% -%,$(call expand_list,$(call unit_list,$(1)))))

# Netlist checks run on the full-size unit netlists, which the unit
# testbenches take. The RTL packages come along, since a testbench may
# import one. The engine's index only names it in assertion messages,
# so its netlist copy takes and ignores it.
GATE_PARAMETERS_jm_engine := , parameter int unsigned ENGINE = 0

$(PNR_BUILD)/gatesim/%/status: $(PNR_BUILD)/synth/%/status syn/reset_harness.awk $$(call unit_inputs,$$*)
	@echo "pnr: netlist simulation of $*"; dir=$(dir $@); rm -rf $$dir; mkdir -p $$dir; \
	if [ "$$(cat $<)" != ok ]; then echo "FAIL: no netlist" > $@; exit 0; fi; \
	sed '0,/^module $*(/s//module $* #(parameter jm_pkg::jm_cfg_t CFG = jm_pkg::JM_CFG_FULL$(GATE_PARAMETERS_$*)) (/' \
	  $(PNR_BUILD)/synth/$*/$*.v > $$dir/netlist.v; \
	printf '%s\n' $(filter %_pkg.sv,$(SYN_FILES)) $(MACRO_MODELS) $$dir/netlist.v $(CELL_MODELS) > $$dir/netlist.f; \
	if awk -v top=$* -f syn/reset_harness.awk $$dir/netlist.v > $$dir/tb_reset.sv 2> $$dir/harness.log; then \
	  $(RUN_TIMED) -o $$dir/reset_usage.txt timeout $(TEST_TIMEOUT) \
	    $(GATE_SIM) -f $$dir/netlist.f $$dir/tb_reset.sv --top tb_reset > $$dir/reset.log 2>&1; \
	  code=$$?; log=$$dir/reset.log; reset=$$($(call gate_judge,$(TEST_TIMEOUT))); \
	else reset="FAIL: no reset testbench, see $${dir}harness.log"; fi; \
	test=$(call unit_test,$*); \
	if [ -z "$$test" ]; then unit="none: not in PNR_UNIT_TESTS"; \
	elif [ ! -f dv/unit/$$test/tb.f ]; then unit="$$test FAIL: dv/unit/$$test/tb.f missing"; \
	else printf '%s\n' +define+JM_NETLIST \
	       $(if $(call unit_test,$*),$(call unit_files,$*,$(call expand_list,dv/unit/$(call unit_test,$*)/tb.f))) \
	       $(MACRO_MODELS) $$dir/netlist.v $(CELL_MODELS) > $$dir/unit.f; \
	     $(RUN_TIMED) -o $$dir/unit_usage.txt timeout $(TEST_TIMEOUT) \
	       $(GATE_SIM) -f $$dir/unit.f --top tb_$$test +OUTDIR=$$dir > $$dir/unit.log 2>&1; \
	     code=$$?; log=$$dir/unit.log; unit="$$test $$($(call gate_judge,$(TEST_TIMEOUT)))"; fi; \
	{ echo "reset $$reset"; echo "unit $$unit"; } > $@

# -----------------------------------------------------------------------------
# Block netlist simulation
# -----------------------------------------------------------------------------

# The top-level testbench runs on the joined netlist without the proof
# checkers, which bind into modules that the netlist has flattened. Every
# module of the netlist takes CFG, which the testbench's probes read. A
# progress line every 10,000 cycles tells how far a run has got.
BLOCK_SIM_DIR  := $(PNR_BUILD)/gatesim/jm_top
BLOCK_TESTS    ?= smoke
BLOCK_TIMEOUT  ?= 14400
BLOCK_CHECKS    = reset $(BLOCK_TESTS)
BLOCK_TB_FILES := $(shell grep -v '^[-+]' dv/top/tb.f) syn/jm_gate_progress.sv \
                  $(foreach folder,$(shell sed -n 's/^+incdir+//p' dv/top/tb.f),$(wildcard $(folder)/*.svh))

.PHONY: synth-gatesim gatesim-block

$(BLOCK_SIM_DIR)/netlist.f: $(BLOCK_DIR)/join.status dv/top/tb.f
	@dir=$(dir $@); mkdir -p $$dir; rm -f $@; \
	if [ "$$(cat $< 2>/dev/null)" != ok ]; then echo "FAIL: no block netlist, see $<"; \
	elif [ ! -s $(BLOCK_DIR)/jm_top.v ]; then echo "FAIL: no block netlist, $(BLOCK_DIR)/jm_top.v missing"; \
	elif sed 's/^module \(jm_[a-z_]*\)(/module \1 #(parameter jm_pkg::jm_cfg_t CFG = jm_pkg::JM_CFG_FULL) (/' \
	       $(BLOCK_DIR)/jm_top.v > $${dir}netlist.v && \
	     { echo +define+JM_NETLIST; grep -v '^-f ' dv/top/tb.f; echo syn/jm_gate_progress.sv; } > $${dir}tb.f && \
	     printf '%s\n' rtl/common/jm_pkg.sv $(MACRO_MODELS) $${dir}netlist.v $(CELL_MODELS) > $@; then echo ok; \
	else rm -f $@; echo "FAIL: copy of the block netlist not written"; fi > $${dir}netlist.status

$(BLOCK_SIM_DIR)/reset.status: $(BLOCK_SIM_DIR)/netlist.f syn/reset_harness.awk
	@echo "block: reset of the netlist from unknown state"; dir=$(dir $@); \
	if [ "$$(cat $${dir}netlist.status)" != ok ]; then cp $${dir}netlist.status $@; exit 0; fi; \
	rm -f $${dir}reset.log $${dir}reset_usage.txt; \
	if ! awk -v top=jm_top -f syn/reset_harness.awk $${dir}netlist.v > $${dir}tb_reset.sv 2> $${dir}harness.log; then \
	  echo "FAIL: no reset testbench, see $${dir}harness.log" > $@; exit 0; fi; \
	$(RUN_TIMED) -o $${dir}reset_usage.txt timeout $(BLOCK_TIMEOUT) \
	  $(GATE_SIM) -f $<  $${dir}tb_reset.sv --top tb_reset > $${dir}reset.log 2>&1; \
	code=$$?; log=$${dir}reset.log; { $(call gate_judge,$(BLOCK_TIMEOUT)); } > $@

$(BLOCK_SIM_DIR)/%.status: $(BLOCK_SIM_DIR)/netlist.f $(BLOCK_TB_FILES)
	@echo "block: top/$* on the netlist"; dir=$(dir $@); \
	if [ "$$(cat $${dir}netlist.status)" != ok ]; then cp $${dir}netlist.status $@; exit 0; fi; \
	mkdir -p $${dir}$*; \
	$(RUN_TIMED) -o $${dir}$*/usage.txt timeout $(BLOCK_TIMEOUT) \
	  $(GATE_SIM) -f $< -f $${dir}tb.f --top tb_top +TEST=$* +SEED=$(SEED) +OUTDIR=$${dir}$* \
	  > $${dir}$*/run.log 2>&1; \
	code=$$?; log=$${dir}$*/run.log; { $(call gate_judge,$(BLOCK_TIMEOUT)); } > $@

# Reset check and top-level tests on the joined netlist, one at a time
gatesim-block: $(BLOCK_CHECKS:%=$(BLOCK_SIM_DIR)/%.status)

# One line a check of the block netlist, and the last progress line of a
# test that did not pass. Sets status to 1 on any check that did not pass.
# A status file older than the join belongs to an earlier netlist, which
# happens when make synth runs after the checks, so it fails.
define block_sim_report
[ -n "$(strip $(BLOCK_TESTS))" ] || { echo "block: FAIL BLOCK_TESTS names no top-level test"; status=1; }; \
printf '%-11s %-8s %8s %8s  %s\n' block check seconds peak_mb verdict; \
for check in $(BLOCK_CHECKS); do \
  file=$(BLOCK_SIM_DIR)/$$check.status; seconds=none; megabytes=none; \
  if [ ! -f $$file ]; then verdict="FAIL: not run"; \
  elif [ ! -f $(BLOCK_DIR)/join.status ]; then verdict="FAIL: no block netlist, $(BLOCK_DIR)/join.status missing"; \
  elif [ $$file -ot $(BLOCK_DIR)/join.status ]; then verdict="FAIL: older than the block netlist"; \
  elif ! $(call pnr_current,$$file); then verdict="FAIL: older than its inputs"; \
  else verdict=$$(head -n 1 $$file); \
    read seconds kilobytes <<< "$$(cat $(BLOCK_SIM_DIR)/$$check/usage.txt $(BLOCK_SIM_DIR)/$${check}_usage.txt \
      2>/dev/null | awk '/ s .* KB$$/ {print $$1, $$3}' | tail -n 1)"; \
    [ -z "$$kilobytes" ] || megabytes=$$(( kilobytes / 1024 )); fi; \
  printf '%-11s %-8s %8s %8s  %s\n' jm_top $$check "$${seconds:-none}" $$megabytes "$${verdict:-FAIL: empty status}"; \
  [ "$$verdict" = PASS ] && continue; status=1; \
  reached=$$(grep '^progress:' $(BLOCK_SIM_DIR)/$$check/run.log 2>/dev/null | tail -n 1); \
  [ -z "$$reached" ] || printf '%-11s %-8s last %s\n' jm_top $$check "$$reached"; \
done
endef

# Verdict of a unit netlist's test, exactly its test and PASS, or none for
# a unit without one. Reads the shell's unit and test.
define unit_test_passed
expected=$$(printf '%s\n' $(PNR_UNIT_TESTS) | sed -n "s/^$$unit://p"); \
if [ -n "$$expected" ]; then [ "$$test" = "$$expected PASS" ]; else [ "$$test" = "none: not in PNR_UNIT_TESTS" ]; fi
endef

# The block netlist, then the reset check and the unit test of each unit
# netlist. A top-level test on the block netlist runs for hours, so the
# unit netlists are checked with their own testbenches as well.
synth-gatesim:
	@$(MAKE) --no-print-directory -j1 gatesim-block
	@$(MAKE) --no-print-directory -j$(SYNTH_JOBS) $(SYN_UNITS:%=$(PNR_BUILD)/gatesim/%/status)
	@status=0; \
	$(block_sim_report); echo; \
	for unit in $(SYN_UNITS); do \
	  file=$(PNR_BUILD)/gatesim/$$unit/status; \
	  reset=$$(sed -n 's/^reset //p' $$file 2>/dev/null); test=$$(sed -n 's/^unit //p' $$file 2>/dev/null); \
	  usage() { tail -n 1 $(PNR_BUILD)/gatesim/$$unit/$$1_usage.txt 2>/dev/null; }; \
	  printf '%-12s %-8s %-40s %s\n' $$unit reset "$${reset:-FAIL: not run}" "$$(usage reset)" \
	    $$unit unit "$${test:-FAIL: not run}" "$$(usage unit)"; \
	  [ "$$reset" = PASS ] || status=1; \
	  { $(unit_test_passed); } || status=1; \
	done; exit $$status

# -----------------------------------------------------------------------------
# pnr
# -----------------------------------------------------------------------------

# Layouts run one at a time, each on PNR_CORES threads
pnr-units: $(foreach unit,$(PNR_UNITS),$(PNR_BUILD)/layout/$(unit)/signoff.log \
             $(PNR_BUILD)/equiv/$(unit)/status $(PNR_BUILD)/gatesim/$(unit)/status)

# Each half of the run is forced to -j1, so that the layouts never overlap,
# and make warns that it resets the jobserver, which is expected. The halves
# share no file once the block netlist's copy is written.
pnr-layouts:
	@$(MAKE) --no-print-directory -j1 pnr-units

pnr-block:
	@$(MAKE) --no-print-directory -j1 gatesim-block

# The port budgets and the copy of the block netlist come first, so that a
# unit netlist older than its sources is synthesized once and not by both
# halves at the same time. The summary is printed even when a half stops
# on a make error.
pnr:
	@$(MAKE) --no-print-directory $(PNR_BUILD)/budgets.status $(BLOCK_SIM_DIR)/netlist.f
	@status=0; \
	$(MAKE) --no-print-directory -j2 pnr-layouts pnr-block || status=1; \
	$(MAKE) --no-print-directory pnr-summary || status=1; \
	exit $$status

# Unit modules of the RTL, those instantiated in the top level or in a unit
# that have a folder of their own under rtl/. A unit left out of SYN_UNITS
# would be synthesized into the top level's logic and never laid out.
RTL_UNIT_FILES = rtl/jm_top.sv $(foreach folder,$(patsubst %/,%,$(wildcard rtl/*/)),$(wildcard $(folder)/jm_$(notdir $(folder)).sv))
RTL_UNITS      = $(sort $(foreach module, \
                   $(shell awk '$$1 ~ /^jm_[a-z0-9_]+$$/ {print $$1}' $(RTL_UNIT_FILES)), \
                   $(if $(wildcard rtl/$(module:jm_%=%)/$(module).sv),$(module))))

# Succeeds when a result of make pnr is up to date with its inputs. It is
# kept out of the summary's own text, because make -n runs every recipe
# line that names $(MAKE) directly.
pnr_current = $(MAKE) --no-print-directory -q $(1)

# The unit list and the port budget check, then one line a unit with the
# worst reset path slacks over both corners, then one line a check of the
# block netlist. The drc column is the sign-off's count on the final layout,
# router the router's last count and wiring the faults of the wiring check. A unit also fails, on a line of its
# own, on a sign-off that did not reach its last line or found a fault, a
# layout of another netlist than the one its size names, and a result that
# make would redo. The target fails on any check that did not pass or run.
pnr-summary:
	@status=0; summary=$(PNR_BUILD)/pnr_summary.txt; \
	{ missing="$(filter-out $(PNR_UNITS),$(SYN_UNITS))"; unlaid="$(filter-out $(PNR_UNITS),$(RTL_UNITS))"; \
	  if [ -z "$(strip $(SYN_UNITS))" ]; then echo "units FAIL: SYN_UNITS names no unit"; status=1; \
	  elif [ -z "$(strip $(PNR_UNITS))" ]; then echo "units FAIL: PNR_UNITS names no unit"; status=1; \
	  elif [ -z "$(strip $(RTL_UNITS))" ]; then echo "units FAIL: no unit instance found in $(RTL_UNIT_FILES)"; status=1; \
	  elif [ -n "$$missing" ]; then echo "units FAIL: $$missing missing from PNR_UNITS"; status=1; \
	  elif [ -n "$$unlaid" ]; then echo "units FAIL: $$unlaid of the RTL missing from PNR_UNITS"; status=1; \
	  else echo "units ok"; fi; \
	  echo "budgets $$(cat $(PNR_BUILD)/budgets.status 2>/dev/null || echo 'FAIL: not run')"; \
	  [ "$$(cat $(PNR_BUILD)/budgets.status 2>/dev/null)" = ok ] || status=1; \
	printf '%-11s %-6s %8s %8s %8s %8s %8s %8s %5s %6s %8s %6s %-6s %5s %-6s %-6s\n' unit size WC_setup WC_hold BC_setup BC_hold rst_setup rst_hold drc router unrouted wiring equiv min reset test; \
	for unit in $(PNR_UNITS); do \
	  layout=$(PNR_BUILD)/layout/$$unit; signoff=$$layout/signoff.log; \
	  fail() { printf '%-11s FAIL %s\n' $$unit "$$1"; status=1; }; \
	  slack() { sed -n "s/^signoff: corner $$1 setup \([^ ]*\) hold \([^ ]*\)$$/\1 \2/p" $$signoff 2>/dev/null | tail -1; }; \
	  read wc_setup wc_hold <<< "$$(slack WC)"; read bc_setup bc_hold <<< "$$(slack BC)"; \
	  read rst_setup rst_hold <<< "$$(sed -n 's/^signoff: corner [A-Z]* reset setup \([^ ]*\) hold \([^ ]*\)$$/\1 \2/p' $$signoff 2>/dev/null | \
	    awk 'NR == 1 || $$1 < setup { setup = $$1 } NR == 1 || $$2 < hold { hold = $$2 } END { if (NR == 2) print setup, hold }')"; \
	  drc=$$(sed -n 's/^signoff: drc violations //p' $$signoff 2>/dev/null | tail -1); \
	  router=$$(sed -n 's/.*Number of violations = \([0-9]*\).*/\1/p' $$layout/logs/asap7/$$unit/base/5_2_route.log 2>/dev/null | tail -1); \
	  unrouted=$$(sed -n 's/^signoff: unrouted nets //p' $$signoff 2>/dev/null | tail -1); \
	  wiring=$$(sed -n 's/^signoff: wiring faults //p' $$signoff 2>/dev/null | tail -1); \
	  equiv=$$(head -1 $(PNR_BUILD)/equiv/$$unit/status 2>/dev/null | cut -d: -f1); \
	  reset=$$(sed -n 's/^reset //p' $(PNR_BUILD)/gatesim/$$unit/status 2>/dev/null | cut -d: -f1); \
	  test=$$(sed -n 's/^unit //p' $(PNR_BUILD)/gatesim/$$unit/status 2>/dev/null); \
	  case " $(PNR_LAYOUT_UNITS) " in *" $$unit "*) size=layout; synth=synth_layout;; *) size=full; synth=synth;; esac; \
	  minutes=$$(awk '/^Log +Elapsed/ { table = 1; next } table && /^Total / && NF == 3 { total = $$2 } END { if (total != "") printf "%.0f", total / 60 }' $$layout/flow.log 2>/dev/null); \
	  printf '%-11s %-6s %8s %8s %8s %8s %8s %8s %5s %6s %8s %6s %-6s %5s %-6s %s\n' $$unit $$size "$${wc_setup:-none}" "$${wc_hold:-none}" \
	    "$${bc_setup:-none}" "$${bc_hold:-none}" "$${rst_setup:-none}" "$${rst_hold:-none}" \
	    "$${drc:-none}" "$${router:-none}" "$${unrouted:-none}" "$${wiring:-none}" "$${equiv:-none}" \
	    "$${minutes:-none}" "$${reset:-none}" "$${test:-none}"; \
	  for value in "$$wc_setup" "$$wc_hold" "$$bc_setup" "$$bc_hold" "$$rst_setup" "$$rst_hold"; do \
	    awk -v slack="$$value" 'BEGIN { exit !(slack == "" || slack + 0 < 0) }' && status=1; done; \
	  [ "$$drc" = 0 ] && [ "$$router" = 0 ] && [ "$$unrouted" = 0 ] && [ "$$wiring" = 0 ] && [ "$$equiv" = ok ] && [ "$$reset" = PASS ] || status=1; \
	  { $(unit_test_passed); } || status=1; \
	  grep -qx 'signoff: done' $$signoff 2>/dev/null || fail "sign-off did not finish, no 'signoff: done' in $$signoff"; \
	  faults=$$(grep -c '^signoff: FAIL' $$signoff 2>/dev/null); \
	  while read -r line; do fail "sign-off: $${line#signoff: FAIL }"; done < <(grep '^signoff: FAIL' $$signoff 2>/dev/null | head -3); \
	  [ "$${faults:-0}" -le 3 ] || fail "sign-off: $$((faults - 3)) more faults in $$signoff"; \
	  copy=$(call PNR_RESULTS,$$unit)/1_2_yosys.v; netlist=$(PNR_BUILD)/$$synth/$$unit/$$unit.v; \
	  if [ ! -f $$copy ]; then fail "no netlist in the layout, $$copy missing"; \
	  elif ! cmp -s $$copy $$netlist; then fail "the layout's netlist is not the $$size netlist $$netlist"; fi; \
	  stale=""; \
	  for file in layout/$$unit/flow.status layout/$$unit/signoff.log equiv/$$unit/status gatesim/$$unit/status; do \
	    [ ! -f $(PNR_BUILD)/$$file ] || $(call pnr_current,$(PNR_BUILD)/$$file) || stale="$$stale $$file"; \
	  done; \
	  [ -z "$$stale" ] || fail "older than its inputs:$$stale"; \
	done; echo; \
	$(block_sim_report); } > $$summary || status=1; \
	cat $$summary; exit $$status
