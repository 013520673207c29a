# LAYOUT
# Each unit of PNR_UNITS is synthesized alone by gatesyn, placed and routed by laypnr under the stock
# OpenROAD-flow-scripts with syn/config.mk, and its routed netlist is proved equal to the RTL by eqcheck.
# The PE array holds its 64 PEs as copies of the PE's own layout. jnp_pe is laid out first and writes its
# abstract (a LEF view, a timing model for each corner and its GDS), and jnp_pe_array is synthesized and
# proved with jnp_pe as a black box and places those views as macros. jnp_pe has no instance in jnp_top
# and takes the parameters of the PE array's.
PNR_DIR        ?= build/pnr
PNR_CONFIG     ?= syn/config.mk
PNR_REPORT_TCL ?= syn/layout_report.tcl
PNR_CORES      ?= 4
PNR_TIMEOUT    ?= 10800
PNR_EQ_WALL    ?= 3600
PNR_REPORT     := tools/pnr_report.py
PNR_PARAMS     := tools/unit_params.py
PNR_INSTANCE_OF_jnp_pe := jnp_pe_array
PNR_BLOCKS_jnp_pe_array := jnp_pe
PNR_ABSTRACT_UNITS := jnp_pe
# Modules of jnp_top that are not laid out. Each reset stage is a single flop, and the rst_n input delay
# of every unit stands for its output.
PNR_NOT_UNITS := jnp_reset_stage
# The clock tree of the PE array spans its 64 PEs and reaches its registers 1.1 to 1.5 ns after the source
# at WC, so from clock tree synthesis on its ports count from the tree's own arrival at each corner
# (pnr_follow.tcl). pnr_report.py then takes a generated soc_clk without source latency for this unit.
PNR_FLOW_VARS_jnp_pe_array := PRE_CTS_TCL=$(CURDIR)/tools/pnr_follow.tcl
# The post-processor repairs setup and hold once more on extracted parasitics after detailed routing
# (pnr_routed_repair.tcl), because its outputs to the scratchpad missed hold at BC after routing.
PNR_FLOW_VARS_jnp_vpu := POST_DETAIL_ROUTE_TCL=$(CURDIR)/tools/pnr_routed_repair.tcl
# The DMA engine does the same, because its request valids to the scratchpad, repaired for hold to 30 ps
# and to 40 ps before routing, ended 2.9 and 2.6 ps short at BC after extraction.
PNR_FLOW_VARS_jnp_dma := POST_DETAIL_ROUTE_TCL=$(CURDIR)/tools/pnr_routed_repair.tcl

# Files of the abstract of a block, in its unit's folder
PNR_ABSTRACT = $(PNR_DIR)/$(1)/abstract/$(1).lef $(PNR_DIR)/$(1)/abstract/$(1)_WC.lib \
  $(PNR_DIR)/$(1)/abstract/$(1)_BC.lib $(PNR_DIR)/$(1)/abstract/$(1).gds

PNR_LIBS = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

# The synthesis stages name a unit's blocks without declaring them, and eqcheck leaves such stages out of
# its hints, so each stage gets the box declarations of the reference.
define PNR_STAGE_BOXES
@for stage in $(PNR_DIR)/$*/eq/in/stages/*.v; do cat $(PNR_DIR)/$*/eq/in/ref.v.boxes >> $$stage; done
endef

# The abstract of a block, written from its final layout
define PNR_ABSTRACT_RECIPE
@echo "pnr $*: abstract"; \
	results=$(PNR_DIR)/$*/flow/results/asap7/$*/base; \
	$(PNR_FLOW) do-generate_abstract > $(PNR_DIR)/$*/abstract.log 2>&1 && \
	mkdir -p $(PNR_DIR)/$*/abstract && \
	cp $$results/$*.lef $$results/$*_WC.lib $$results/$*_BC.lib $(PNR_DIR)/$*/abstract/ && \
	cp $$results/6_final.gds $(PNR_DIR)/$*/abstract/$*.gds || \
	echo "error: no abstract of $*" | tee $(PNR_DIR)/$*/abstract.err
endef

# Variables that the flow's own Makefile reads, for every step of one unit
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
  JNP_ROOT=$(CURDIR) JNP_UNIT=$* JNP_NETLIST=$(abspath $(PNR_DIR)/$*/synth/$*.v) \
  JNP_BLOCKS="$(PNR_BLOCKS_$*)" JNP_PNR_DIR=$(abspath $(PNR_DIR)) \
  WORK_HOME=$(abspath $(PNR_DIR)/$*/flow) OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) \
  $(PNR_FLOW_VARS_$*)

# Every unit runs even after one fails, and the summary of each is printed at the end. The run fails
# as well when a module of jnp_top is neither in PNR_ALL_UNITS nor in PNR_NOT_UNITS. A run of some units
# says which units of the block it left out.
define PNR_RECIPE
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set"; exit 1; }
	@test -n "$(strip $(PNR_UNITS))" || { echo "error: PNR_UNITS names no unit"; exit 1; }
	@for tool in $(LAYPNR) $(EQCHECK); do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not on PATH"; exit 1; }; \
	done
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	echo; \
	for unit in $(PNR_UNITS); do \
	  cat $(PNR_DIR)/$$unit/summary.txt 2> /dev/null || echo "$$unit FAIL no summary"; \
	  grep -q "^$$unit PASS " $(PNR_DIR)/$$unit/summary.txt 2> /dev/null || status=1; \
	done; \
	modules=$$(python3 $(PNR_PARAMS) --top rtl/top/jnp_top.sv --modules rtl) || modules=; \
	test -n "$$modules" || { echo "jnp_top FAIL no list of its modules"; status=1; }; \
	missing=; \
	for module in $$modules; do \
	  case " $(PNR_ALL_UNITS) $(PNR_NOT_UNITS) " in *" $$module "*) ;; *) missing="$$missing $$module" ;; esac; \
	done; \
	test -z "$$missing" || { echo "jnp_top FAIL not in PNR_ALL_UNITS:$$missing"; status=1; }; \
	skipped="$(strip $(filter-out $(PNR_UNITS),$(PNR_ALL_UNITS)))"; \
	test -z "$$skipped" || echo "jnp_top PARTIAL run, units not laid out: $$skipped"; \
	exit $$status
endef

# ONE UNIT
pnr-%: FORCE
	@for file in $(PNR_LIBS) $(SYNTH_LEFS) $(foreach block,$(PNR_BLOCKS_$*),$(call PNR_ABSTRACT,$(block))); do \
	  test -f $$file || { echo "error: no file $$file"; exit 1; }; \
	done
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*/synth $(PNR_DIR)/$*/eq/in
	@echo "pnr $*: synthesis"
	@params=$$(python3 $(PNR_PARAMS) --top rtl/top/jnp_top.sv --unit $* \
	  $(if $(PNR_INSTANCE_OF_$*),--instance-of $(PNR_INSTANCE_OF_$*))) || exit 1; \
	overrides=$$(for param in $$params; do printf -- '-G%s ' $$param; done); \
	timeout $(SYNTH_TIMEOUT) $(SYNTH) --top $* $$overrides $(addprefix --lib ,$(PNR_LIBS)) \
	  $(foreach block,$(PNR_BLOCKS_$*),--blackbox $(block) --lib $(PNR_DIR)/$(block)/abstract/$(block)_WC.lib) \
	  --sdc $(SYNTH_SDC) --same-polarity --mem-max-bits $(SYNTH_MEMORY_MAX_BITS) --threads $(SYNTH_THREADS) --stages $(PNR_DIR)/$*/eq/in/stages \
	  -o $(PNR_DIR)/$*/synth/$*.v -f $(RTL_FILES) > $(PNR_DIR)/$*/synth/synth.log 2>&1 && \
	$(SYNTH) ref --top $* $$overrides $(addprefix --lib ,$(SYNTH_MACRO_LIBS)) $(addprefix --blackbox ,$(PNR_BLOCKS_$*)) \
	  --findings $(PNR_DIR)/$*/eq/ref_findings.txt \
	  -o $(PNR_DIR)/$*/eq/in/ref.v -f $(RTL_FILES) > $(PNR_DIR)/$*/eq/ref.log 2>&1 || \
	  { echo "error: synthesis of $* failed, see $(PNR_DIR)/$*/synth/"; python3 $(PNR_REPORT) --unit $* --dir $(PNR_DIR)/$* --period-sdc $(SYNTH_SDC); exit 1; }
	$(if $(PNR_BLOCKS_$*),$(PNR_STAGE_BOXES))
	@echo "pnr $*: layout"
	@timeout $(PNR_TIMEOUT) $(PNR_FLOW) > $(PNR_DIR)/$*/flow.log 2>&1; echo $$? > $(PNR_DIR)/$*/flow.rc
	$(if $(filter $*,$(PNR_ABSTRACT_UNITS)),$(PNR_ABSTRACT_RECIPE))
	@$(PNR_FLOW) RUN_SCRIPT=$(abspath $(PNR_REPORT_TCL)) RUN_LOG_NAME_STEM=layout_report run \
	  > $(PNR_DIR)/$*/layout_report.log 2>&1 || true
	@echo "pnr $*: equivalence"
	@if [ -f $(PNR_DIR)/$*/flow/results/asap7/$*/base/6_final.v ]; then \
	  cp $(PNR_DIR)/$*/flow/results/asap7/$*/base/6_final.v $(PNR_DIR)/$*/eq/in/net.v; \
	  { echo "input_paths:"; \
	    echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	    echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	    echo "verilog_design1_top: '$*'"; \
	    echo "verilog_design2_top: '$*'"; \
	    echo "liberty_files: [$$(printf "'%s', " $(PNR_LIBS) | sed 's/, $$//')]"; \
	    echo "mode: replace"; \
	    echo "golden_x: free"; \
	    echo "coarse_cells: true"; \
	    echo "clock: ['clk']"; \
	    echo "hints: ['in/stages']"; \
	    echo "budget_wall_s: $(PNR_EQ_WALL)"; \
	    echo "threads: $(PNR_CORES)"; \
	  } > $(PNR_DIR)/$*/eq/job.yaml; \
	  cd $(PNR_DIR)/$*/eq && $(EQCHECK) --config job.yaml > eq.log 2>&1; echo $$? > eq.rc; \
	fi
	@python3 $(PNR_REPORT) --unit $* --dir $(PNR_DIR)/$* --period-sdc $(SYNTH_SDC) $(if $(filter $*,$(PNR_ABSTRACT_UNITS)),--abstract) \
	  $(if $(findstring pnr_follow.tcl,$(PNR_FLOW_VARS_$*)),--soc-clock-follows)

# GATE LEVEL
# The netlist of make synth runs tb_gate and then tb_ports in poppy from unknown state, with the platform's
# cell models and no specify blocks, so every gate has zero delay. The macros use the project's own models.
# tb_ports runs the job of the test top_ports_conv, and GATES_JOB_ARGS can give it a smaller shape. Two
# more runs of tb_ports fail a job on a load and on a store error and then run the convolution again
# without a reset, as top_ports_recovery and top_ports_recovery_store do. They keep their own shape,
# because each error must fall in a running compute.
GATES_DIR      ?= build/gates
GATES_NETLIST  ?= $(SYNTH_DIR)/$(TOP).v
GATES_TIMEOUT  ?= 7200
GATES_JOB_ARGS ?=
GATES_CELLS     = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
                  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# One run of the netlist, from the bench, its file list, the log name, the pass line and the plusargs
define GATES_RUN
	@start=$$(date +%s); \
	$(SIM_ENV) timeout $(GATES_TIMEOUT) $(SIM) sim $(SIM_THREADS) -nospecify $(GATES_CELLS) -f rtl/common/macros_sim.f \
	  -f $(2) $(GATES_NETLIST) --top $(1) --seed $(TEST_SEED) $(5) > $(GATES_DIR)/$(3).log 2>&1; \
	status=$$?; \
	echo "$(1): wall time $$(( $$(date +%s) - start )) s, exit $$status" | tee -a $(GATES_DIR)/$(3).log; \
	grep -E "INIT_DONE|^JOB|^OUTPUT|^RATE|TEST CYCLES|TEST PASSED|TEST FAILED|Error|error" $(GATES_DIR)/$(3).log | head -20; \
	test $$status -eq 0 && grep -qE "^TEST PASSED $(4)( |$$)" $(GATES_DIR)/$(3).log
endef

define GATES_RECIPE
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set"; exit 1; }
	@test -f $(GATES_NETLIST) || { echo "error: no netlist $(GATES_NETLIST), run make synth first"; exit 1; }
	@mkdir -p $(GATES_DIR)
	@rm -f $(GATES_DIR)/gates.log $(GATES_DIR)/ports.log $(GATES_DIR)/recovery.log $(GATES_DIR)/recovery_store.log
	$(call GATES_RUN,tb_gate,dv/gate/tb_gate.f,gates,gate_regs,)
	$(call GATES_RUN,tb_ports,dv/gate/tb_ports.f,ports,top_ports_conv,$(GATES_JOB_ARGS))
	$(call GATES_RUN,tb_ports,dv/gate/tb_ports.f,recovery,top_ports_recovery,+recovery)
	$(call GATES_RUN,tb_ports,dv/gate/tb_ports.f,recovery_store,top_ports_recovery_store,+recovery +store_error)
endef
