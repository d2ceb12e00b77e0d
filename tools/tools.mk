# =============================================================================
# tools.mk : simulator and synthesis tool commands
# =============================================================================

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------

# Four-state run from unknown register contents, and the seed feeds
# $urandom. Files without a time unit take 1 ns / 1 ps, as in Verilator.
# Compiled models are kept in the build folder, so that the runs of one file
# list compile it once.
# $(call sim_run,FILE_LIST,TOP,PLUSARGS)
SIM_CACHE := $(abspath $(BUILD))/sim/cache
sim_run    = poppy sim --cache $(SIM_CACHE) --timescale 1ns/1ps -f $(1) --top $(2) --seed $(SEED) $(3)

# The same run, ended by the hundredth error, for copies with deliberate bugs
# that can fail an assertion on every cycle
# $(call sim_run_bounded,FILE_LIST,TOP,PLUSARGS)
sim_run_bounded = $(call sim_run,$(1),$(2),--stop-after-errors 100 $(3))

# Compile and elaborate only, so a build error is told apart from a failed run
# $(call sim_elab,FILE_LIST,TOP)
sim_elab = poppy elab --timescale 1ns/1ps -f $(1) --top $(2)

# -----------------------------------------------------------------------------
# Synthesis lint
# -----------------------------------------------------------------------------

# The macro models are trusted and declare the PDK macros that the RAM
# wrappers instantiate when SYNTHESIS is defined.
MACRO_MODELS := $(shell cat rtl/common/macros/macros.f)

# SV-217 marks an unknown, such as the x a macro model drives after an idle
# cycle, carried into a two-state value that simulation reads as 0 and the
# netlist as any value. gatesyn only warns on it, so the warning fails here.
# $(call elab_lint,TOP,FILE_LIST)
elab_lint = ( log=$$(gatesyn lint --top $(1) --rules chip --no-latches \
                     $(addprefix --ours ,$(MACRO_MODELS)) -f $(2) 2>&1); code=$$?; \
              printf '%s\n' "$$log"; \
              if [ $$code -eq 0 ] && printf '%s\n' "$$log" | grep -q '\[SV-217\]'; then \
                echo "elab: $(1) carries an unknown into two-state logic (SV-217)"; code=1; \
              fi; \
              exit $$code )

# -----------------------------------------------------------------------------
# Versions
# -----------------------------------------------------------------------------

TOOL_VERSIONS = gatesyn --version; laypnr -version; poppy --version; eqcheck --version
