# =============================================================================
# mutants.mk : run the mutant table against the unit tests
# =============================================================================

# Each row of the table is a deliberate test bug. It is applied to a copy of
# rtl/ and dv/ under $(MUTANT_DIR)/<id>, never to the design, and the copy's
# own unit test is run there in the simulator with the seed of make test.
# dv/mutants/apply.py finds the row's line, as the table's header states.

ifndef MUTANT_SELF
MUTANT_SELF := $(lastword $(MAKEFILE_LIST))

.PHONY: mutants mutant-results mutants-summary

MUTANT_TABLE   := dv/mutants/mutants.tsv
MUTANT_WAIVERS := dv/mutants/waivers.txt
MUTANT_DIR     := $(abspath $(BUILD))/mutants
MUTANT_JOBS    ?= $(JOBS)
MUTANT_WAIVER_LIMIT := 2

# Limits of processor time for each process of a run, and a wall-clock
# safety against a run that hangs
MUTANT_TIMEOUT          ?= 300
MUTANT_WALL_LIMIT       ?= 1800
MUTANT_EQY_TIMEOUT      ?= 1800
MUTANT_EQY_WALL_LIMIT   ?= 5400

MUTANT_ROWS    := $(if $(wildcard $(MUTANT_TABLE)),$(shell awk -F'\t' '/^m[0-9]/ {print $$1 "/" $$8}' $(MUTANT_TABLE)))
MUTANT_IDS     := $(foreach row,$(MUTANT_ROWS),$(firstword $(subst /, ,$(row))))
MUTANT_UNITS   := dv/unit/tests.txt
MUTANT_LISTED  := $(if $(wildcard $(MUTANT_UNITS)),$(shell sed -e 's/#.*//' $(MUTANT_UNITS)))

# A row of a listed unit waits for that unit's unmutated run, which is the
# unit's simulator run of make test
$(foreach row,$(MUTANT_ROWS),$(eval \
  $(MUTANT_DIR)/$(firstword $(subst /tb_, ,$(row)))/result: \
  $(addprefix $(BUILD)/results/sim/unit/,$(addsuffix .result,$(filter $(lastword $(subst /tb_, ,$(row))),$(MUTANT_LISTED))))))

# $(call mutant_field,ID,COLUMN) prints one field of a row
mutant_field = awk -F'\t' -v id=$(1) '$$1 == id {print $$$(2); exit}' $(MUTANT_TABLE)

# =============================================================================
# One copy, build and run
# =============================================================================

# $(call mutant_copy,DIR) starts DIR afresh with rtl/ and dv/
define mutant_copy
rm -rf $(1); mkdir -p $(1); cp -r rtl dv $(1)/
endef

# $(call mutant_run,DIR,UNIT) builds and runs tb_UNIT in DIR and writes
# DIR/verdict: PASS, FAIL with the reason, build error or time-out. A
# time-out is no kill, but the testbench's own cycle watchdog is one.
define mutant_run
cd $(1); \
if [ -z "$(strip $(call sim_run_bounded,x,y,z))" ] || [ -z "$(strip $(call sim_elab,x,y))" ]; then \
  echo "build error: simulator command undefined"; \
elif [ ! -f dv/unit/$(2)/tb.f ]; then echo "build error: dv/unit/$(2)/tb.f missing"; \
elif ! $(call sim_elab,dv/unit/$(2)/tb.f,tb_$(2)) > build.log 2>&1; then \
  echo "build error: see $(1)/build.log"; \
else \
  { $(timed) ( $(call limited,$(MUTANT_TIMEOUT),$(MUTANT_WALL_LIMIT)) \
      $(call sim_run_bounded,dv/unit/$(2)/tb.f,tb_$(2),+OUTDIR=$(1)) > run.log 2>&1 ); } 2> ../time; code=$$?; \
  if [ $$code -eq 124 ]; then echo "time-out: after $(MUTANT_WALL_LIMIT) s of wall-clock time"; \
  elif [ $$code -eq 152 ] || [ $$code -eq 137 ]; then echo "time-out: after $(MUTANT_TIMEOUT) s of processor time"; \
  elif grep -qE '(^|: )FAIL' run.log; then grep -m1 -oE 'FAIL.*' run.log; \
  elif [ $$code -ne 0 ]; then \
    echo "FAIL: exit code $$code $$(grep -m1 -iE 'error|assert' run.log | cut -c1-100)"; \
  elif grep -qx '[[:space:]]*PASS[[:space:]]*' run.log; then echo PASS; \
  else echo "FAIL: no PASS line"; fi; \
fi > $(1)/verdict
endef

# $(call mutant_prove,ID,DIR) checks the unmutated design against the copy in
# DIRtree with dv/mutants/ID.eqy and prints proved, or why not. A failed,
# undecided or timed-out proof is no proof. The proof's own make runs its
# partitions under the job slots of this make.
define mutant_prove
if ! command -v eqy > /dev/null; then echo "not proved: eqy missing"; \
else \
  sed -e "s#@ROOT@#$(CURDIR)#g" -e "s#@MUTANT@#$(2)tree#g" dv/mutants/$(1).eqy > $(2)$(1).eqy; \
  { $(timed) ( $(call limited,$(MUTANT_EQY_TIMEOUT),$(MUTANT_EQY_WALL_LIMIT)) \
      eqy -f -d $(2)eqy $(2)$(1).eqy > $(2)eqy.log 2>&1 ); } 2> $(2)eqy.time; code=$$?; \
  if [ $$code -eq 124 ]; then \
    echo "not proved: time-out after $(MUTANT_EQY_WALL_LIMIT) s of wall-clock time"; \
  elif [ $$code -eq 152 ] || [ $$code -eq 137 ]; then \
    echo "not proved: time-out after $(MUTANT_EQY_TIMEOUT) s of processor time"; \
  elif [ $$code -eq 0 ] && grep -q 'DONE (PASS' $(2)eqy.log; then echo proved; \
  else echo "not proved: eqy exit code $$code, see $(2)eqy.log"; fi; \
fi
endef

# $(call mutant_prove_sby,ID,DIR) runs the miter proof dv/mutants/ID.sby of
# the design against the copy in DIRtree and prints proved, or why not. The
# row's file must be the only file of rtl/ that the copy changes. Its module
# is renamed with the suffix _mutant into DIR, so that the harness can hold
# the design and the copy side by side. Every task of the file must pass, its
# cover task included. The limits are those of an equivalence proof, and a
# failed, undecided or timed-out proof is no proof. The shell is in the
# copy's folder by then, so the design's files are named from $(CURDIR).
define mutant_prove_sby
file=$$($(call mutant_field,$(1),2)); \
changed=$$(diff -rq $(CURDIR)/rtl $(2)tree/rtl 2>&1); \
if ! command -v sby > /dev/null; then echo "not proved: sby missing"; \
elif [ "$$changed" != "Files $(CURDIR)/$$file and $(2)tree/$$file differ" ]; then \
  echo "not proved: the copy does not change $$file alone"; \
elif [ "$$(grep -c '^module ' $(2)tree/$$file)" -ne 1 ]; then \
  echo "not proved: $$file does not hold exactly one module"; \
else \
  sed -e 's/^module \([A-Za-z0-9_]*\)$$/module \1_mutant/' $(2)tree/$$file \
    > $(2)$$(basename $$file .sv)_mutant.sv; \
  sed -e "s#@ROOT@#$(CURDIR)#g" -e "s#@MUTANT@#$(patsubst %/,%,$(2))#g" $(CURDIR)/dv/mutants/$(1).sby > $(2)$(1).sby; \
  { $(timed) ( $(call limited,$(MUTANT_EQY_TIMEOUT),$(MUTANT_EQY_WALL_LIMIT)) \
      sby -f --prefix $(2)sby $(2)$(1).sby > $(2)sby.log 2>&1 ); } 2> $(2)sby.time; code=$$?; \
  tasks=$$(grep -c '\] DONE (' $(2)sby.log); passed=$$(grep -c '\] DONE (PASS' $(2)sby.log); \
  if [ $$code -eq 124 ]; then \
    echo "not proved: time-out after $(MUTANT_EQY_WALL_LIMIT) s of wall-clock time"; \
  elif [ $$code -eq 152 ] || [ $$code -eq 137 ]; then \
    echo "not proved: time-out after $(MUTANT_EQY_TIMEOUT) s of processor time"; \
  elif [ $$code -eq 0 ] && [ $$tasks -gt 0 ] && [ $$passed -eq $$tasks ]; then echo proved; \
  else echo "not proved: sby exit code $$code, $$passed of $$tasks tasks passed, see $(2)sby.log"; fi; \
fi
endef

# =============================================================================
# Mutants
# =============================================================================

# Result lines: killed, survived, build error, time-out, gone, ambiguous,
# not run or no baseline, each with its detail.
$(MUTANT_DIR)/%/result: FORCE
	+@test=$$($(call mutant_field,$*,8)); unit=$${test#tb_}; \
	mkdir -p $(dir $@); \
	if ! echo " $(MUTANT_LISTED) " | grep -q " $$unit "; then \
	  echo "not run: $$test is not in $(MUTANT_UNITS)" > $@; exit 0; fi; \
	where=$$(dv/mutants/apply.py $*); code=$$?; \
	if [ $$code -ne 0 ]; then echo "$$where" > $@; exit 0; fi; \
	base=$$(cat $(BUILD)/results/sim/unit/$$unit.result 2>/dev/null || echo "no result"); \
	if [ "$$base" != PASS ]; then echo "no baseline: unmutated $$test gave $$base" > $@; exit 0; fi; \
	tree=$(dir $@)tree; \
	$(call mutant_copy,$$tree); \
	if ! dv/mutants/apply.py $* $$tree > $(dir $@)where 2>&1; then \
	  echo "build error: $$(cat $(dir $@)where)" > $@; exit 0; fi; \
	$(call mutant_run,$$tree,$$unit); \
	verdict=$$(cat $$tree/verdict); \
	case "$$verdict" in \
	  PASS) echo "survived: $$test passes" ;; \
	  FAIL*) echo "killed: $${verdict#FAIL: }" ;; \
	  *) echo "$$verdict" ;; \
	esac > $@; \
	if [ -f dv/mutants/$*.eqy ]; then $(call mutant_prove,$*,$(dir $@)) > $(dir $@)proof; \
	elif [ -f dv/mutants/$*.sby ]; then $(call mutant_prove_sby,$*,$(dir $@)) > $(dir $@)proof; fi

mutant-results: $(MUTANT_IDS:%=$(MUTANT_DIR)/%/result)

# =============================================================================
# Summary
# =============================================================================

# Survivors pass only as a listed waiver (id, a colon and the reason) or with
# a passing proof of equivalence in dv/mutants/<id>.eqy or, for a row that
# changes a reset value, a passing miter proof in dv/mutants/<id>.sby. The
# proof runs on every row that has one. A row with a proof that its test
# kills fails, because the two disagree. Rows whose unit test is not listed
# yet are reported and fail nothing.
mutants:
	@start=$$(date +%s); \
	rm -rf $(MUTANT_DIR); mkdir -p $(MUTANT_DIR); \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -f $(MUTANT_SELF) \
	  -j$(MUTANT_JOBS) --output-sync=target mutant-results; \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -f $(MUTANT_SELF) mutants-summary; \
	status=$$?; \
	echo "mutants: $$(( $$(date +%s) - start )) s"; \
	exit $$status

mutants-summary:
	@status=0; \
	if [ ! -f $(MUTANT_TABLE) ]; then echo "mutants: $(MUTANT_TABLE) missing"; exit 1; fi; \
	bad=$$(awk -F'\t' '!/^#/ && !/^id\t/ && (NF != 8 || $$1 !~ /^m[0-9]+$$/)' $(MUTANT_TABLE)); \
	if [ -n "$$bad" ]; then echo "mutants: unparsed table rows:"; echo "$$bad"; status=1; fi; \
	if [ -z "$(MUTANT_IDS)" ]; then echo "mutants: no rows in $(MUTANT_TABLE)"; exit 1; fi; \
	waivers=0; \
	if [ -f $(MUTANT_WAIVERS) ]; then \
	  waivers=$$(grep -cv '^[[:space:]]*\(#\|$$\)' $(MUTANT_WAIVERS)); \
	  if grep -v '^[[:space:]]*\(#\|$$\)' $(MUTANT_WAIVERS) | grep -qv '^m[0-9]*:[[:space:]]*[^[:space:]]'; then \
	    echo "mutants: a waiver without an id and a reason"; status=1; fi; \
	fi; \
	if [ $$waivers -gt $(MUTANT_WAIVER_LIMIT) ]; then \
	  echo "mutants: $$waivers waivers, at most $(MUTANT_WAIVER_LIMIT) allowed"; status=1; fi; \
	killed=0; survived=0; equivalent=0; waived=0; known=0; gone=0; waiting=0; broken=0; \
	for id in $(MUTANT_IDS); do \
	  result=$$(cat $(MUTANT_DIR)/$$id/result 2>/dev/null || echo "no result"); \
	  where=$$(cat $(MUTANT_DIR)/$$id/where 2>/dev/null || \
	           echo $$($(call mutant_field,$$id,2)):$$($(call mutant_field,$$id,3))); \
	  test=$$($(call mutant_field,$$id,8)); note=""; \
	  proof=$$(cat $(MUTANT_DIR)/$$id/proof 2>/dev/null || echo "not proved: no proof ran"); \
	  prover=$$(cd dv/mutants && ls $$id.eqy $$id.sby 2>/dev/null | head -n 1); \
	  case "$$result" in \
	    killed*) \
	      killed=$$((killed + 1)); \
	      if [ -n "$$prover" ]; then note=" (but $$prover: $$proof)"; status=1; fi ;; \
	    gone*) gone=$$((gone + 1)); status=1 ;; \
	    "not run"*) waiting=$$((waiting + 1)) ;; \
	    survived*) \
	      survived=$$((survived + 1)); \
	      reason=$$(sed -n "s/^$$id:[[:space:]]*//p" $(MUTANT_WAIVERS) 2>/dev/null); \
	      if [ -n "$$prover" ]; then \
	        if [ "$$proof" = proved ]; then \
	          equivalent=$$((equivalent + 1)); note=" (proved equivalent, $$prover)"; \
	        else note=" ($$proof)"; status=1; fi; \
	      elif [ -n "$$reason" ]; then waived=$$((waived + 1)); note=" (waived: $$reason)"; \
	      elif $(call known_issue,mutant/$$id); then known=$$((known + 1)); note=" (known issue)"; \
	      else status=1; fi ;; \
	    *) broken=$$((broken + 1)); status=1 ;; \
	  esac; \
	  printf '%-4s %-11s %-36s %s%s\n' $$id $$test $$where "$$result" "$$note"; \
	done; \
	echo "$$killed killed, $$survived survived ($$equivalent equivalent, $$waived waived," \
	     "$$known known issues)," \
	     "$$broken build errors, time-outs or missing baselines, $$gone gone," \
	     "$$waiting not run"; \
	exit $$status

endif
