# =============================================================================
# pnr.mk : synthesis and layout settings of the block
# =============================================================================

PNR_BUILD       ?= $(BUILD)/pnr
FLOW_HOME       ?= /opt/orfs/flow
ASAP7_LIB_DIR   := $(FLOW_HOME)/platforms/asap7/lib/NLDM

include syn/macros.mk

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------

# Slow corner, regular threshold voltage, as the flow's WC_NLDM_LIB_FILES
SYN_STD_LIBS    := $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_MACRO_LIBS  := $(foreach macro,$(JM_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)

# The platform's own list, so that the flow finds no barred cell
SYN_DONT_USE    := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# -----------------------------------------------------------------------------
# Designs
# -----------------------------------------------------------------------------

# Every unit at full size, each from the whole file list and one SDC
SYN_SDC         := syn/jm_synth.sdc
SYN_CONSTRAINTS := $(SYN_SDC) syn/jm_top.sdc syn/jm_ports.tcl syn/port_budgets.txt
SYN_FILE_LIST   := rtl/jm_top.f
SYN_UNITS       := jm_csr jm_verdict jm_parse jm_tcam jm_window jm_engine \
                   jm_dispatch jm_ingress jm_capdma jm_flowctx jm_pktbuf

# Units that are laid out, one at a time. Those of PNR_LAYOUT_UNITS are
# laid out at the layout size, the others at full size.
PNR_UNITS       := jm_csr jm_verdict jm_window jm_engine jm_parse jm_tcam \
                   jm_dispatch jm_ingress jm_capdma jm_flowctx jm_pktbuf
PNR_LAYOUT_UNITS := jm_tcam jm_dispatch jm_flowctx jm_pktbuf
PNR_LAYOUT_CFG  := jm_pkg::JM_CFG_LAYOUT
PNR_CONFIG      := syn/config.mk
PNR_TARGET      ?= finish

# Unit testbenches run on the synthesized netlists (dv/unit/<name>/tb_<name>.sv),
# as unit:test. The packet buffer's testbench also
# instantiates the ingress, which stays RTL. The flow cache's testbench
# times its aging and scanner cases by registers inside the RTL, so that
# netlist gets the reset check alone, as do the ingress and the window,
# which have no testbench of their own.
PNR_UNIT_TESTS  := jm_csr:csr jm_parse:parse jm_verdict:verdict jm_tcam:tcam jm_dispatch:dispatch \
                   jm_engine:engine jm_capdma:capdma jm_pktbuf:pktbuf

# Port budgets of every connection between units, from the top level's
# netlist with the units as instances
BUDGET_TABLE    := syn/port_budgets.txt
BUDGET_CHECK     = python3 syn/check_budgets.py --table $(BUDGET_TABLE) $(addprefix --lib ,$(SYN_STD_LIBS))

# Expands nested -f lists into project paths
expand_list = $(foreach entry,$(shell sed -e 's/\/\/.*//' -e 's/^-f[[:space:]]*/@/' $(1)), \
                $(if $(filter @%,$(entry)),$(call expand_list,$(patsubst @%,%,$(entry))),$(entry)))
SYN_FILES       = $(call expand_list,$(SYN_FILE_LIST))
