# =============================================================================
# synth.mk : gatesyn, laypnr and eqcheck commands of synth and pnr
# =============================================================================

include syn/pnr.mk

LAYPNR        := /usr/local/bin/laypnr
SYNTH_THREADS ?= 2
SYNTH_JOBS    ?= 2

.PHONY: synth synth-units synth-summary pnr pnr-units pnr-summary

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

# $(call gatesyn_run,TOP,OUT_DIR[,PARAMETERS])
define gatesyn_run
mkdir -p $(2); \
SYNTH_TOP=$(1) SYNTH_OUT=$(abspath $(2)) SYNTH_FILES="$(SYN_FILES)" SYNTH_PARAMETERS="$(3)" \
SYNTH_LIBS="$(SYN_STD_LIBS)" SYNTH_MACRO_LIBS="$(SYN_MACRO_LIBS)" \
SYNTH_DONT_USE="$(SYN_DONT_USE)" SYNTH_SDC=$(abspath $(SYN_SDC)) \
SYNTH_THREADS=$(SYNTH_THREADS) \
gatesyn tools/synth.tcl > $(2)/synth.log 2>&1
endef

$(PNR_BUILD)/synth/%/status: $(SYN_FILES) $(SYN_SDC) syn/jm_top.sdc tools/synth.tcl
	@echo "synth: $*"; mkdir -p $(dir $@); \
	if $(call gatesyn_run,$*,$(dir $@)); then echo ok; \
	else echo "FAIL: see $(dir $@)synth.log"; fi > $@

synth-units: $(SYN_UNITS:%=$(PNR_BUILD)/synth/%/status)

# Units laid out at the reduced size have a netlist of their own
$(PNR_BUILD)/synth_layout/%/status: $(SYN_FILES) $(SYN_SDC) syn/jm_top.sdc tools/synth.tcl
	@echo "synth: $* at $(PNR_LAYOUT_CFG)"; mkdir -p $(dir $@); \
	if $(call gatesyn_run,$*,$(dir $@),CFG=$(PNR_LAYOUT_CFG)); then echo ok; \
	else echo "FAIL: see $(dir $@)synth.log"; fi > $@

# Netlist folder of a laid-out unit
pnr_synth = $(PNR_BUILD)/$(if $(filter $(1),$(PNR_LAYOUT_UNITS)),synth_layout,synth)/$(1)

# One line a unit: cells, registers, area, macros, the estimate's slack and
# the worst setup slack of each path group
synth:
	@$(MAKE) --no-print-directory -j$(SYNTH_JOBS) synth-units
	@$(MAKE) --no-print-directory synth-summary

synth-summary:
	@status=0; summary=$(PNR_BUILD)/synth/summary.txt; \
	{ printf '%-12s %9s %9s %10s %6s %9s %9s %9s %9s %9s\n' unit cells registers area_um2 macros estimate in2reg reg2reg reg2out in2out; \
	for unit in $(SYN_UNITS); do \
	  dir=$(PNR_BUILD)/synth/$$unit; log=$$dir/synth.log; \
	  if [ "$$(cat $$dir/status 2>/dev/null)" != ok ]; then \
	    printf '%-12s FAIL: synthesis did not finish\n' $$unit; status=1; continue; fi; \
	  field() { sed -n "/^==== results/,/^====/s/^$$1 //p" $$log | head -1; }; \
	  group() { sed -n "/^==== group $$1/,/^====/{s/^Endpoint .*, slack //p}" $$log | head -1; }; \
	  estimate=$$(sed -n 's/.*FLOW-040.* the clock of [0-9]* ps is \(met with\|missed by\) \([0-9]*\) ps.*/\1 \2/p' $$log | \
	    awk '{print ($$1 == "met") ? $$3 : -$$3}'); \
	  macros=$$(grep -c '^ *fake[a-z0-9_]* ' $$dir/$$unit.v); \
	  printf '%-12s %9s %9s %10s %6s %9s %9s %9s %9s %9s\n' $$unit "$$(field cells)" "$$(field registers)" \
	    "$$(field area)" $$macros "$$estimate" "$$(group in2reg)" "$$(group reg2reg)" \
	    "$$(group reg2out)" "$$(group in2out)"; \
	done; } > $$summary; \
	cat $$summary; exit $$status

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

$(PNR_BUILD)/gatesim/%/status: $$(call pnr_synth,$$*)/status syn/reset_harness.awk
	@echo "pnr: netlist simulation of $*"; dir=$(dir $@); rm -rf $$dir; mkdir -p $$dir; \
	if [ "$$(cat $<)" != ok ]; then echo "FAIL: no netlist" > $@; exit 0; fi; \
	sed '0,/^module $*(/s//module $* #(parameter jm_pkg::jm_cfg_t CFG = jm_pkg::JM_CFG_FULL) (/' \
	  $(call pnr_synth,$*)/$*.v > $$dir/netlist.v; \
	printf '%s\n' rtl/common/jm_pkg.sv $(MACRO_MODELS) $$dir/netlist.v $(CELL_MODELS) > $$dir/netlist.f; \
	awk -v top=$* -f syn/reset_harness.awk $$dir/netlist.v > $$dir/tb_reset.sv; \
	timeout $(TEST_TIMEOUT) $(GATE_SIM) -f $$dir/netlist.f $$dir/tb_reset.sv --top tb_reset > $$dir/reset.log 2>&1; \
	code=$$?; log=$$dir/reset.log; reset=$$($(judge)); \
	test=$(call unit_test,$*); \
	if [ -n "$(filter $*,$(PNR_LAYOUT_UNITS))" ]; then unit="none: the testbench runs the full size"; \
	elif [ -z "$$test" ]; then unit="none: no unit testbench"; \
	else timeout $(TEST_TIMEOUT) $(GATE_SIM) -f $$dir/netlist.f dv/unit/$$test/tb_$$test.sv --top tb_$$test \
	       +OUTDIR=$$dir > $$dir/unit.log 2>&1; \
	     code=$$?; log=$$dir/unit.log; unit="$$test $$($(judge))"; fi; \
	{ echo "reset $$reset"; echo "unit $$unit"; } > $@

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
