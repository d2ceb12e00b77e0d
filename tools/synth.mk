# =============================================================================
# synth.mk : gatesyn, laypnr and eqcheck commands of synth and pnr
# =============================================================================

include syn/pnr.mk

LAYPNR        := /usr/local/bin/laypnr
SYNTH_THREADS ?= 2
SYNTH_JOBS    ?= 2

.PHONY: synth synth-units synth-summary synth-block synth-block-summary pnr pnr-units pnr-summary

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

$(PNR_BUILD)/synth/%/status: $(SYN_FILES) $(SYN_SDC) syn/jm_top.sdc tools/synth.tcl
	@echo "synth: $*"; mkdir -p $(dir $@); \
	if $(call gatesyn_run,$*,$(dir $@)); then echo ok; \
	else echo "FAIL: see $(dir $@)synth.log"; fi > $@

synth-units: $(SYN_UNITS:%=$(PNR_BUILD)/synth/%/status)

# Units laid out at the reduced size have a netlist of their own
$(PNR_BUILD)/synth_layout/%/status: $(SYN_FILES) $(SYN_SDC) syn/jm_top.sdc tools/synth.tcl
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
	@$(MAKE) --no-print-directory -j$(SYNTH_JOBS) synth-block
	@status=0; \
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
# the four engines share one netlist. That netlist is too large to be read
# whole for timing on this machine, so the block is timed on the interface
# logic of each unit (syn/interface_model.py), which holds every path that
# crosses a unit port as it is. Each model is timed alone against its unit
# first, and the summary lists the differences.
BLOCK_DIR      := $(PNR_BUILD)/block
BLOCK_FILLER   := BUFx24_ASAP7_75t_R
BLOCK_TIE_HIGH := TIEHIx1_ASAP7_75t_R:H
MODEL_ARGS      = $(addprefix --lib ,$(SYN_STD_LIBS)) $(addprefix --macro-lib ,$(SYN_MACRO_LIBS)) \
                  --filler $(BLOCK_FILLER) --tie-high $(BLOCK_TIE_HIGH)

# Timing of a netlist as it is written. Wide nets that synthesis leaves to
# layout are timed unbuffered here, where the synthesis reports take them as
# buffered, so a unit's figures are taken again from its whole netlist.
# $(call timing_run,TOP,NETLIST,INSTANCES,LOG)
define timing_run
TIMING_TOP=$(1) TIMING_NETLIST=$(2) TIMING_INSTANCES=$(3) \
SYNTH_LIBS="$(SYN_STD_LIBS)" SYNTH_MACRO_LIBS="$(SYN_MACRO_LIBS)" \
SYNTH_DONT_USE="$(SYN_DONT_USE)" SYNTH_SDC=$(abspath $(SYN_SDC)) \
$(RUN_TIMED) -o $(4).usage gatesyn tools/block_timing.tcl > $(4) 2>&1
endef

# $(call join_run,NETLISTS,OUT)
define join_run
awk -v netlists='$(1)' -v instances=$(BLOCK_DIR)/instances.txt -f syn/join_netlist.awk \
  $(BLOCK_DIR)/glue/jm_top.v > $(2).part 2> $(2).log && mv $(2).part $(2)
endef

$(BLOCK_DIR)/glue/status: $(SYN_FILES) $(SYN_SDC) syn/jm_top.sdc tools/synth.tcl
	@echo "synth: jm_top with the units as black boxes"; mkdir -p $(dir $@); \
	if $(call gatesyn_run,jm_top,$(dir $@),$(SYN_UNITS)); then echo ok; \
	else echo "FAIL: see $(dir $@)synth.log"; fi > $@

$(BLOCK_DIR)/model/%/status: $(PNR_BUILD)/synth/%/status syn/interface_model.py tools/block_timing.tcl
	@echo "synth: interface model of $*"; dir=$(dir $@); mkdir -p $$dir; \
	if [ "$$(cat $<)" != ok ]; then echo "FAIL: no netlist"; \
	elif ! $(RUN_TIMED) -o $${dir}model_usage.txt python3 syn/interface_model.py $(MODEL_ARGS) \
	       $(PNR_BUILD)/synth/$*/$*.v $${dir}$*.v > $${dir}model.log 2>&1; then \
	  echo "FAIL: see $${dir}model.log"; \
	elif ! $(call timing_run,$*,$${dir}$*.v,,$${dir}model_timing.log); then \
	  echo "FAIL: see $${dir}model_timing.log"; \
	elif ! $(call timing_run,$*,$(PNR_BUILD)/synth/$*/$*.v,,$${dir}unit_timing.log); then \
	  echo "FAIL: see $${dir}unit_timing.log"; \
	else echo ok; fi > $@

$(BLOCK_DIR)/join.status: $(BLOCK_DIR)/glue/status $(SYN_UNITS:%=$(PNR_BUILD)/synth/%/status) \
                          syn/join_netlist.awk
	@echo "synth: joining the block netlist"; rm -f $(BLOCK_DIR)/jm_top.v; \
	failed=$$(grep -L '^ok$$' $(filter %/status,$^)); \
	if [ -n "$$failed" ]; then echo "FAIL: no netlist from $$failed"; \
	elif $(call join_run,$(PNR_BUILD)/synth/%/%.v,$(BLOCK_DIR)/jm_top.v); then echo ok; \
	else echo "FAIL: see $(BLOCK_DIR)/jm_top.v.log"; fi > $@

$(BLOCK_DIR)/model.status: $(BLOCK_DIR)/glue/status $(SYN_UNITS:%=$(BLOCK_DIR)/model/%/status) \
                           syn/join_netlist.awk
	@echo "synth: joining the interface models"; rm -f $(BLOCK_DIR)/jm_top_model.v; \
	failed=$$(grep -L '^ok$$' $(filter %/status,$^)); \
	if [ -n "$$failed" ]; then echo "FAIL: no model from $$failed"; \
	elif $(call join_run,$(BLOCK_DIR)/model/%/%.v,$(BLOCK_DIR)/jm_top_model.v); then echo ok; \
	else echo "FAIL: see $(BLOCK_DIR)/jm_top_model.v.log"; fi > $@

$(BLOCK_DIR)/timing.status: $(BLOCK_DIR)/model.status tools/block_timing.tcl $(SYN_SDC) syn/jm_top.sdc
	@echo "synth: timing of the block"; \
	if [ "$$(cat $<)" != ok ]; then echo "FAIL: no block model"; \
	elif $(call timing_run,jm_top,$(BLOCK_DIR)/jm_top_model.v,$(BLOCK_DIR)/instances.txt,$(BLOCK_DIR)/timing.log); then echo ok; \
	else echo "FAIL: see $(BLOCK_DIR)/timing.log"; fi > $@

synth-block: $(BLOCK_DIR)/join.status $(BLOCK_DIR)/timing.status

# The block's figures and run, the check of each interface model against
# its whole unit, and the paths into each instance from the others. The
# target fails if a step did not run or a figure is missing from a log.
synth-block-summary:
	@summary=$(BLOCK_DIR)/summary.txt; log=$(BLOCK_DIR)/timing.log; status=0; \
	for check in glue/status join.status model.status timing.status; do \
	  if [ "$$(cat $(BLOCK_DIR)/$$check 2>/dev/null)" != ok ]; then \
	    echo "block: FAIL $$check: $$(cat $(BLOCK_DIR)/$$check 2>/dev/null || echo not run)"; status=1; fi; \
	done; [ $$status = 0 ] || exit 1; \
	field() { sed -n "/^==== results/,/^====/s/^$$1 //p" $$2 | head -1; }; \
	group() { sed -n "/^==== group $$1/,/^====/{s/^Endpoint .*, slack //p}" $$2 | head -1; }; \
	usage() { awk '/ s .* KB$$/ {print $$1, int($$3 / 1024)}' $$1; }; \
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
	  printf 'block groups in2reg %s reg2out %s in2out %s\n' "$$(group in2reg $$log)" \
	    "$$(group reg2out $$log)" "$$(group in2out $$log)"; \
	  for step in synth model; do \
	    for unit in $(SYN_UNITS); do \
	      file=$(PNR_BUILD)/synth/$$unit/usage.txt; [ $$step = model ] && file=$(BLOCK_DIR)/model/$$unit/model_usage.txt; \
	      usage $$file; \
	    done | awk -v step=$$step '{wall += $$1; if ($$2 > peak) peak = $$2} \
	      END {printf "run %s %.0f s %d MB (sum of the units, largest unit)\n", step, wall, peak}'; \
	  done; \
	  echo "run top $$(usage $(BLOCK_DIR)/glue/usage.txt | awk '{print $$1, "s", $$2, "MB"}')"; \
	  echo "run timing $$(usage $$log.usage | awk '{print $$1, "s", $$2, "MB"}')"; \
	  echo "model cells $$(field cells $$log) area_um2 $$(field area $$log)"; \
	  echo; \
	  printf '%-12s %-8s %11s %11s\n' unit group unit model; \
	  for unit in $(SYN_UNITS); do \
	    for kind in in2reg reg2out in2out; do \
	      whole=$$(group $$kind $(BLOCK_DIR)/model/$$unit/unit_timing.log); \
	      model=$$(group $$kind $(BLOCK_DIR)/model/$$unit/model_timing.log); \
	      [ -n "$$whole$$model" ] && printf '%-12s %-8s %11s %11s\n' $$unit $$kind "$${whole:-none}" "$${model:-none}"; \
	    done; \
	  done; \
	  echo; \
	  awk -f tools/block_report.awk $(BLOCK_DIR)/instances.txt $$log > $(BLOCK_DIR)/paths.txt; \
	  printf '%-22s %-22s %10s %7s  %s\n' from to worst failing 'startpoint -> endpoint'; \
	  awk '$$1 == "pair"' $(BLOCK_DIR)/paths.txt | sort -g -k4 | \
	    awk '{printf "%-22s %-22s %10s %7s  %s -> %s\n", $$2, $$3, $$4, $$5, $$6, $$7}'; \
	  echo; \
	  printf '%-22s %-22s %10s %5s %5s %-22s %4s %5s %6s\n' from to slack from via 'via instances' top to fanout; \
	  awk '$$1 == "path"' $(BLOCK_DIR)/paths.txt | sort -g -k4 | \
	    awk '{printf "%-22s %-22s %10s %5s %5s %-22s %4s %5s %6s  %s -> %s\n", $$2, $$3, $$4, $$5, $$6, $$7, $$8, $$9, $$10, $$11, $$12}'; \
	} > $$summary; \
	cat $$summary; \
	grep -q '^block groups in2reg [-0-9]' $$summary && grep -q '^pair' $(BLOCK_DIR)/paths.txt || \
	  { echo "block: FAIL a figure is missing from $$log"; exit 1; }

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

.SECONDEXPANSION:
$(PNR_BUILD)/layout/%/flow.status: $$(call pnr_synth,$$*)/status
	@echo "pnr: layout of $*"; mkdir -p $(dir $@); \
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

$(PNR_BUILD)/layout/%/signoff.log: $(PNR_BUILD)/layout/%/flow.status syn/jm_signoff.tcl
	@echo "pnr: sign-off timing of $*"; \
	if [ "$$(cat $<)" != ok ]; then echo "signoff: FAIL no layout" > $@; exit 0; fi; \
	( $(call flow_run,$*,run RUN_SCRIPT=$(abspath syn/jm_signoff.tcl)) ) > $@ 2>&1 || \
	echo "signoff: FAIL exit $$?" >> $@

# -----------------------------------------------------------------------------
# Netlist simulation
# -----------------------------------------------------------------------------

# The testbenches pass CFG to the unit, so the netlist copy takes it too
CELL_MODELS := $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/, \
                 asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
                 asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v \
                 asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
GATE_SIM     = poppy sim --timescale 1ns/1ps -nospecify --threads 1 --seed $(SEED)
unit_test    = $(patsubst $(1):%,%,$(filter $(1):%,$(PNR_UNIT_TESTS)))

# Netlist checks run on the full-size unit netlists, which the unit
# testbenches take
$(PNR_BUILD)/gatesim/%/status: $(PNR_BUILD)/synth/%/status syn/reset_harness.awk
	@echo "pnr: netlist simulation of $*"; dir=$(dir $@); rm -rf $$dir; mkdir -p $$dir; \
	if [ "$$(cat $<)" != ok ]; then echo "FAIL: no netlist" > $@; exit 0; fi; \
	sed '0,/^module $*(/s//module $* #(parameter jm_pkg::jm_cfg_t CFG = jm_pkg::JM_CFG_FULL) (/' \
	  $(PNR_BUILD)/synth/$*/$*.v > $$dir/netlist.v; \
	printf '%s\n' rtl/common/jm_pkg.sv $(MACRO_MODELS) $$dir/netlist.v $(CELL_MODELS) > $$dir/netlist.f; \
	awk -v top=$* -f syn/reset_harness.awk $$dir/netlist.v > $$dir/tb_reset.sv; \
	timeout $(TEST_TIMEOUT) $(GATE_SIM) -f $$dir/netlist.f $$dir/tb_reset.sv --top tb_reset > $$dir/reset.log 2>&1; \
	code=$$?; log=$$dir/reset.log; reset=$$($(judge)); \
	test=$(call unit_test,$*); \
	if [ -z "$$test" ]; then unit="none: not in PNR_UNIT_TESTS"; \
	else timeout $(TEST_TIMEOUT) $(GATE_SIM) -f $$dir/netlist.f dv/unit/$$test/tb_$$test.sv --top tb_$$test \
	       +OUTDIR=$$dir > $$dir/unit.log 2>&1; \
	     code=$$?; log=$$dir/unit.log; unit="$$test $$($(judge))"; fi; \
	{ echo "reset $$reset"; echo "unit $$unit"; } > $@

# -----------------------------------------------------------------------------
# Block netlist simulation
# -----------------------------------------------------------------------------

# The top-level testbench runs on the joined netlist without the proof
# checkers, which bind into modules that the netlist has flattened.
BLOCK_SIM_DIR  := $(PNR_BUILD)/gatesim/jm_top
BLOCK_TESTS    ?= smoke
BLOCK_TIMEOUT  ?= 14400

.PHONY: synth-gatesim

$(BLOCK_SIM_DIR)/netlist.f: $(BLOCK_DIR)/join.status
	@mkdir -p $(dir $@); rm -f $@; \
	if [ "$$(cat $<)" != ok ]; then echo "FAIL: no block netlist" > $(dir $@)netlist.status; exit 0; fi; \
	sed '0,/^module jm_top(/s//module jm_top #(parameter jm_pkg::jm_cfg_t CFG = jm_pkg::JM_CFG_FULL) (/' \
	  $(BLOCK_DIR)/jm_top.v > $(dir $@)netlist.v; \
	printf '%s\n' rtl/common/jm_pkg.sv $(MACRO_MODELS) $(dir $@)netlist.v $(CELL_MODELS) > $@; \
	grep -v '^-f ' dv/top/tb.f > $(dir $@)tb.f; \
	echo ok > $(dir $@)netlist.status

$(BLOCK_SIM_DIR)/reset.status: $(BLOCK_SIM_DIR)/netlist.f syn/reset_harness.awk
	@echo "synth: reset of the block netlist from unknown state"; dir=$(dir $@); \
	if [ "$$(cat $${dir}netlist.status)" != ok ]; then cp $${dir}netlist.status $@; exit 0; fi; \
	awk -v top=jm_top -f syn/reset_harness.awk $${dir}netlist.v > $${dir}tb_reset.sv; \
	$(RUN_TIMED) -o $${dir}reset_usage.txt timeout $(BLOCK_TIMEOUT) \
	  $(GATE_SIM) -f $<  $${dir}tb_reset.sv --top tb_reset > $${dir}reset.log 2>&1; \
	code=$$?; log=$${dir}reset.log; { $(judge); } > $@

$(BLOCK_SIM_DIR)/%.status: $(BLOCK_SIM_DIR)/netlist.f
	@echo "synth: top/$* on the block netlist"; dir=$(dir $@); \
	if [ "$$(cat $${dir}netlist.status)" != ok ]; then cp $${dir}netlist.status $@; exit 0; fi; \
	mkdir -p $${dir}$*; \
	$(RUN_TIMED) -o $${dir}$*/usage.txt timeout $(BLOCK_TIMEOUT) \
	  $(GATE_SIM) -f $< -f $${dir}tb.f --top tb_top +TEST=$* +SEED=$(SEED) +OUTDIR=$${dir}$* \
	  > $${dir}$*/run.log 2>&1; \
	code=$$?; log=$${dir}$*/run.log; { $(judge); } > $@

# Reset check and top-level tests on the joined netlist, one at a time,
# then the reset check and the unit test of each unit netlist. A top-level
# test on the block netlist runs for hours, so the unit netlists are checked
# with their own testbenches as well.
synth-gatesim:
	@$(MAKE) --no-print-directory -j1 $(BLOCK_SIM_DIR)/reset.status $(BLOCK_TESTS:%=$(BLOCK_SIM_DIR)/%.status)
	@$(MAKE) --no-print-directory -j$(SYNTH_JOBS) $(SYN_UNITS:%=$(PNR_BUILD)/gatesim/%/status)
	@status=0; \
	for check in reset $(BLOCK_TESTS); do \
	  verdict=$$(cat $(BLOCK_SIM_DIR)/$$check.status 2>/dev/null || echo "FAIL: not run"); \
	  usage=$$(cat $(BLOCK_SIM_DIR)/$$check/usage.txt $(BLOCK_SIM_DIR)/$${check}_usage.txt 2>/dev/null | tail -1); \
	  printf 'jm_top       %-8s %-40s %s\n' $$check "$$verdict" "$$usage"; \
	  [ "$$verdict" = PASS ] || status=1; \
	done; \
	for unit in $(SYN_UNITS); do \
	  file=$(PNR_BUILD)/gatesim/$$unit/status; \
	  reset=$$(sed -n 's/^reset //p' $$file 2>/dev/null); test=$$(sed -n 's/^unit //p' $$file 2>/dev/null); \
	  printf '%-12s %-8s %s\n' $$unit reset "$${reset:-FAIL: not run}" $$unit unit "$${test:-FAIL: not run}"; \
	  [ "$$reset" = PASS ] || status=1; \
	  case "$$test" in none*|*PASS) ;; *) status=1;; esac; \
	done; exit $$status

# -----------------------------------------------------------------------------
# pnr
# -----------------------------------------------------------------------------

# Layouts run one at a time, each on PNR_CORES threads
pnr-units: $(foreach unit,$(PNR_UNITS),$(PNR_BUILD)/layout/$(unit)/signoff.log \
             $(PNR_BUILD)/equiv/$(unit)/status $(PNR_BUILD)/gatesim/$(unit)/status)

# One line a unit, and a failure for any check that did not pass or run
pnr:
	@$(MAKE) --no-print-directory -j1 pnr-units
	@$(MAKE) --no-print-directory pnr-summary

pnr-summary:
	@status=0; summary=$(PNR_BUILD)/pnr_summary.txt; \
	{ printf '%-11s %-6s %8s %8s %8s %8s %5s %8s %-6s %5s %-6s %-6s\n' unit size WC_setup WC_hold BC_setup BC_hold drc unrouted equiv min reset test; \
	for unit in $(PNR_UNITS); do \
	  layout=$(PNR_BUILD)/layout/$$unit; signoff=$$layout/signoff.log; \
	  slack() { sed -n "s/^signoff: corner $$1 setup \([^ ]*\) hold \([^ ]*\)$$/\1 \2/p" $$signoff 2>/dev/null | tail -1; }; \
	  read wc_setup wc_hold <<< "$$(slack WC)"; read bc_setup bc_hold <<< "$$(slack BC)"; \
	  drc=$$(sed -n 's/.*Number of violations = \([0-9]*\).*/\1/p' $$layout/logs/asap7/$$unit/base/5_2_route.log 2>/dev/null | tail -1); \
	  unrouted=$$(sed -n 's/^signoff: unrouted nets //p' $$signoff 2>/dev/null | tail -1); \
	  equiv=$$(head -1 $(PNR_BUILD)/equiv/$$unit/status 2>/dev/null | cut -d: -f1); \
	  reset=$$(sed -n 's/^reset //p' $(PNR_BUILD)/gatesim/$$unit/status 2>/dev/null | cut -d: -f1); \
	  test=$$(sed -n 's/^unit //p' $(PNR_BUILD)/gatesim/$$unit/status 2>/dev/null); \
	  size=$$(case " $(PNR_LAYOUT_UNITS) " in *" $$unit "*) echo layout;; *) echo full;; esac); \
	  minutes=$$(awk '/^Log +Elapsed/ { table = 1; next } table && /^Total / && NF == 3 { total = $$2 } END { if (total != "") printf "%.0f", total / 60 }' $$layout/flow.log 2>/dev/null); \
	  printf '%-11s %-6s %8s %8s %8s %8s %5s %8s %-6s %5s %-6s %s\n' $$unit $$size "$${wc_setup:-none}" "$${wc_hold:-none}" \
	    "$${bc_setup:-none}" "$${bc_hold:-none}" "$${drc:-none}" "$${unrouted:-none}" "$${equiv:-none}" \
	    "$${minutes:-none}" "$${reset:-none}" "$${test:-none}"; \
	  for value in "$$wc_setup" "$$wc_hold" "$$bc_setup" "$$bc_hold"; do \
	    awk -v slack="$$value" 'BEGIN { exit !(slack == "" || slack + 0 < 0) }' && status=1; done; \
	  [ "$$drc" = 0 ] && [ "$$unrouted" = 0 ] && [ "$$equiv" = ok ] && [ "$$reset" = PASS ] || status=1; \
	  case "$$test" in none*|*PASS) ;; *) status=1;; esac; \
	done; } > $$summary; \
	cat $$summary; exit $$status
