# =============================================================================
# formal.mk : unit proofs and their assertion checks in simulation
# =============================================================================

# Each proof is a harness and a task of its .sby file. Every proof must end
# in PASS: a failed, undecided or timed-out proof fails the target, and so
# does a missing tool. The simulation runs bind the same properties as
# concurrent assertions into the units and drive them with random traffic.
# The time limit is processor time, for each process of a proof (the model
# build and each solver), so that it holds whatever else the machine runs.
# The wall-clock limit is a safety against a run that hangs.
FORMAL_BUILD      := $(BUILD)/formal
FORMAL_TIMEOUT    ?= 600
FORMAL_WALL_LIMIT ?= 3600
FORMAL_JOBS       ?= $(JOBS)
FORMAL_TOOLS   := sby yosys yosys-abc yices-smt2 boolector bitwuzla
# The longest proofs come first, so that they start first under -j
FORMAL_PROOFS  := dispatch.place dispatch.order parse.bound parse.waitqueue0 parse.waitqueue1 \
                  verdict.bound parse.order parse.waitstage bank.tcam \
                  parse.known parse.cover parse.bmc parse.stamps parse.waitout \
                  verdict.known verdict.cover \
                  cells.unique cells.starve \
                  release.prove release.cover \
                  dispatch.handoff dispatch.lock dispatch.cover dispatch.bmc \
                  flowctx.rules flowctx.rulescover flowctx.portcover \
                  flowctx.cover \
                  bank.engine bank.csr bank.timing bank.tcamcover bank.enginecover bank.csrcover
FORMAL_SIMS    := parse verdict cells release dispatch flowctx bank
FORMAL_RESULTS := $(FORMAL_PROOFS:%=$(FORMAL_BUILD)/results/proof/%.result) \
                  $(FORMAL_SIMS:%=$(FORMAL_BUILD)/results/sim/%.result)

.PHONY: formal formal-results formal-summary

formal:
	@rm -rf $(FORMAL_BUILD)/results
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(FORMAL_JOBS) --output-sync=target \
	  formal-results
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) formal-summary

formal-summary:
	@mkdir -p $(FORMAL_BUILD)/results; rm -f $(FORMAL_BUILD)/results/summary.txt; \
	passed=0; failed=0; known=0; \
	for item in $(FORMAL_PROOFS:%=proof/%) $(FORMAL_SIMS:%=sim/%); do \
	  verdict=$$(cat $(FORMAL_BUILD)/results/$$item.result 2>/dev/null || echo "FAIL no result"); \
	  note=""; \
	  case "$$verdict" in \
	    PASS*) passed=$$((passed + 1)) ;; \
	    *) failed=$$((failed + 1)); \
	       if $(call known_issue,formal/$${item#*/}); then known=$$((known + 1)); note=" (known issue)"; fi ;; \
	  esac; \
	  printf '%-22s  %s%s\n' "$$item" "$$verdict" "$$note" | tee -a $(FORMAL_BUILD)/results/summary.txt; \
	done; \
	echo "formal: $$passed passed, $$failed failed, $$known of them known issues"; \
	[ $$failed -eq $$known ]

formal-results: $(FORMAL_RESULTS)

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------

# The result holds PASS and the wall-clock seconds, or FAIL and the reason.
# sby runs under this make's job slots, so a task's second solver waits for a
# free core. A solver stopped at its processor-time limit leaves the proof
# undecided. The engine then reports a signal or, for an SMT solver, an end
# of its output, which a crash of the solver would give as well.
$(FORMAL_BUILD)/results/proof/%.result: FORCE
	@mkdir -p $(dir $@)
	+@name=$(word 1,$(subst ., ,$*)); task=$(word 2,$(subst ., ,$*)); \
	work=$(FORMAL_BUILD)/$${name}_$$task; \
	for tool in $(FORMAL_TOOLS); do \
	  if ! command -v $$tool > /dev/null; then echo "FAIL $$tool missing" > $@; exit 0; fi; \
	done; \
	if [ ! -f dv/formal/$$name/$$name.sby ]; then echo "FAIL dv/formal/$$name/$$name.sby missing" > $@; exit 0; fi; \
	start=$$(date +%s); \
	{ $(timed) ( $(call limited,$(FORMAL_TIMEOUT),$(FORMAL_WALL_LIMIT)) \
	    sby -f -d $$work dv/formal/$$name/$$name.sby $$task > $$work.log 2>&1 ); } 2> $$work.time; code=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	status=$$(awk 'NR == 1 {print $$1}' $$work/status 2>/dev/null); \
	if [ $$code -eq 124 ]; then \
	  echo "FAIL undecided after $(FORMAL_WALL_LIMIT) s of wall-clock time" > $@; \
	elif [ $$code -eq 0 ] && [ "$$status" = PASS ]; then \
	  echo "PASS $$seconds s" > $@; \
	elif [ $$code -eq 152 ] || [ $$code -eq 137 ] || \
	     grep -qE 'returncode=-(24|9)\)|Unexpected EOF response from solver' $$work.log; then \
	  echo "FAIL undecided, a solver ended at $(FORMAL_TIMEOUT) s of processor time, see $$work.log" > $@; \
	else \
	  echo "FAIL $${status:-ERROR} (sby exit $$code) after $$seconds s, see $$work.log" > $@; \
	fi

# -----------------------------------------------------------------------------
# Assertion checks in simulation
# -----------------------------------------------------------------------------

$(FORMAL_BUILD)/results/sim/%.result: FORCE
	@mkdir -p $(dir $@) $(FORMAL_BUILD)/sim/$*
	@log=$(FORMAL_BUILD)/sim/$*/run.log; \
	if [ -z "$(strip $(call sim_run,x,y,z))" ]; then echo "FAIL simulator command undefined" > $@; exit 0; fi; \
	if [ ! -f dv/formal/$*/sim.f ]; then echo "FAIL dv/formal/$*/sim.f missing" > $@; exit 0; fi; \
	start=$$(date +%s); \
	{ $(timed) ( $(call limited,$(FORMAL_TIMEOUT),$(FORMAL_WALL_LIMIT)) \
	    $(call sim_run,dv/formal/$*/sim.f,tb_$*_sva,+OUTDIR=$(FORMAL_BUILD)/sim/$*) > $$log 2>&1 ); } \
	  2> $(FORMAL_BUILD)/sim/$*.time; \
	code=$$?; seconds=$$(( $$(date +%s) - start )); \
	if [ $$code -eq 124 ]; then echo "FAIL timed out after $(FORMAL_WALL_LIMIT) s" > $@; \
	elif [ $$code -eq 152 ]; then echo "FAIL over $(FORMAL_TIMEOUT) s of processor time" > $@; \
	elif [ $$code -eq 137 ]; then echo "FAIL killed, by a time limit or from outside" > $@; \
	elif grep -q '^FAIL' $$log; then grep -m1 '^FAIL' $$log > $@; \
	elif [ $$code -ne 0 ]; then echo "FAIL exit code $$code, see $$log" > $@; \
	elif grep -qx '[[:space:]]*PASS[[:space:]]*' $$log; then echo "PASS $$seconds s" > $@; \
	else echo "FAIL no PASS line, see $$log" > $@; fi

FORCE:
