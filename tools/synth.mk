# SYNTHESIS
# Slow-corner cells of the ASAP7 platform at the primary threshold voltage, and the Liberty view of every
# macro that tools/macro_stubs.sv declares. The macros go last, because the first library sets the units.
SYNTH_DIR      ?= build/synth
SYNTH_SDC      ?= syn/jnp_top.sdc
SYNTH_CONFIG   ?= syn/config.mk
SYNTH_THREADS  ?= 4
# The effort and the seed of gatesyn's build. The order in which it meets the gates decides much of the
# slack before buffering: on the same RTL, seed 1 and high effort moved it by 26 ps and 198 ps.
SYNTH_EFFORT   ?= medium
SYNTH_SEED     ?= 0
SYNTH_TIMEOUT  ?= 3600
SYNTH_MEMORY_MAX_BITS ?= 12288
SYNTH_SCRIPT   := tools/synth.tcl
SYNTH_REPORT   := tools/synth_report.py
ASAP7_LIB_DIR   = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
                    AO_RVT_SS_nldm_211120.lib.gz \
                    INVBUF_RVT_SS_nldm_220122.lib.gz \
                    OA_RVT_SS_nldm_211120.lib.gz \
                    SEQ_RVT_SS_nldm_220123.lib \
                    SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACROS   := $(shell awk '/^module fake/ { print $$2 }' tools/macro_stubs.sv)
SYNTH_MACRO_LIBS = $(foreach macro,$(SYNTH_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)

# The technology, cell and macro LEF files give the wire estimate its layers and the cells their sizes.
ASAP7_LEF_DIR   = $(FLOW_HOME)/platforms/asap7/lef
SYNTH_LEFS      = $(ASAP7_LEF_DIR)/asap7_tech_1x_201209.lef \
                  $(ASAP7_LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef \
                  $(foreach macro,$(SYNTH_MACROS),$(ASAP7_LEF_DIR)/$(macro).lef)

# The log is the report, and synth_report.py fails on a missing section or a line it cannot read.
define SYNTH_RECIPE
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set"; exit 1; }
	@for file in $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) $(SYNTH_LEFS); do \
	  test -f $$file || { echo "error: no file $$file"; exit 1; }; \
	done
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/synth.log $(SYNTH_DIR)/$(TOP).v
	timeout $(SYNTH_TIMEOUT) $(SYNTH) $(SYNTH_SCRIPT) $(TOP) $(RTL_FILES) $(SYNTH_SDC) \
	  $(SYNTH_DIR) $(SYNTH_THREADS) $(SYNTH_MEMORY_MAX_BITS) "$(SYNTH_LEFS)" \
	  "$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" $(SYNTH_EFFORT) $(SYNTH_SEED) \
	  > $(SYNTH_DIR)/synth.log 2>&1 || { grep -E "ERROR|error" $(SYNTH_DIR)/synth.log | head -20; \
	  echo "error: synthesis failed or timed out, see $(SYNTH_DIR)/synth.log"; exit 1; }
	python3 $(SYNTH_REPORT) --log $(SYNTH_DIR)/synth.log --config $(SYNTH_CONFIG) \
	  --period-sdc $(SYNTH_SDC) --summary $(SYNTH_DIR)/summary.txt
endef
