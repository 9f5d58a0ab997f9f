# Commands of the simulator, synthesis, the router and the equivalence checker.
# The rest of the build refers to these variables only.

# TOOLS ON THE MACHINE
TOOL_COMMANDS := poppy gatesyn laypnr eqcheck

# SIMULATOR
# Templates filled in by dv/scripts/run_tests.py.
export TME_SIM := poppy sim --top {top} --seed {seed} -f {filelist} {sources} {params} {plusargs} {extra}
export TME_SIM_PARAM := -G{name}={value}
export TME_SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module {module}
# A unit testbench: $(1) top, $(2) sources and options
SIM_UNIT = poppy sim --top $(1) --seed 1 $(2)
export TME_SIM_UNIT := poppy sim --top {top} --seed 1 {sources}

# ELABORATION CHECK
# Chip rules refuse latches, combinational loops, undriven and multiply driven nets.
# $(1) file list, $(2) parameters, $(3) top when it is not the equalizer
ELAB = gatesyn lint --rules chip --no-latches --top $(or $(3),tme_edc) $(2) -F $(1)

# SYNTHESIS
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS := $(addprefix $(ASAP7_LIB_DIR)/,\
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
# Macro libraries come last because the first library sets the units.
ASAP7_MACRO_LIBS := $(addprefix $(ASAP7_LIB_DIR)/,\
  fakeregfile_32x46.lib fakeregfile_64x64.lib fakeregfile_128x64.lib)
SYNTH_THREADS ?= $(shell nproc)
# Units kept as modules so that the cell report counts each one
SYNTH_UNITS := tme_ingress tme_ffe tme_slicer tme_adapt tme_mon_csr
# $(1) file list, $(2) parameters, $(3) output folder, $(4) decision unit (tme_dfe or tme_mlse)
SYNTH = gatesyn --top tme_edc $(foreach lib,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),--lib $(lib)) \
  -D TME_USE_MACROS \
  --threads $(SYNTH_THREADS) --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
  --dont-use 'SDF*' --dont-use 'ICG*' --sdc syn/tme_edc.sdc --same-polarity \
  $(foreach unit,$(SYNTH_UNITS) $(4),--keep $(unit)) \
  --stat $(3)/cells.txt -o $(3)/tme_edc.v $(2) -F $(1) > $(3)/synth.log 2>&1
# The clock-recovery block, its units kept as modules: $(1) file list, $(2) parameters,
# $(3) output folder
CDR_SYNTH_UNITS := tme_cdr_ted tme_cdr_freq tme_cdr_lock tme_cdr_loop tme_cdr_csr
SYNTH_CDR = gatesyn --top tme_cdr $(foreach lib,$(ASAP7_SLOW_LIBS),--lib $(lib)) \
  --threads $(SYNTH_THREADS) --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
  --dont-use 'SDF*' --dont-use 'ICG*' --sdc syn/tme_cdr.sdc --same-polarity \
  $(foreach unit,$(CDR_SYNTH_UNITS),--keep $(unit)) \
  --stat $(3)/cells.txt -o $(3)/tme_cdr.v $(2) -F $(1) > $(3)/synth.log 2>&1
# The Reed-Solomon decoder, its units kept as modules and its data buffer on
# the register-file macros: $(1) file list, $(2) parameters, $(3) output folder
RSFEC_SYNTH_UNITS := tme_rsfec_align tme_rsfec_syndrome tme_rsfec_kes tme_rsfec_chien \
  tme_rsfec_lock tme_rsfec_correct tme_rsfec_mon tme_rsfec_csr
SYNTH_RSFEC = gatesyn --top tme_rsfec $(foreach lib,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),--lib $(lib)) \
  -D TME_USE_MACROS \
  --threads $(SYNTH_THREADS) --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
  --dont-use 'SDF*' --dont-use 'ICG*' --sdc syn/tme_rsfec.sdc --same-polarity \
  $(foreach unit,$(RSFEC_SYNTH_UNITS),--keep $(unit)) \
  --stat $(3)/cells.txt -o $(3)/tme_rsfec.v $(2) -F $(1) > $(3)/synth.log 2>&1
# One unit alone: $(1) top, $(2) file list from the project folder, $(3) parameters,
# $(4) output folder, $(5) constraints, $(6) modules kept for the cell report
SYNTH_UNIT = gatesyn --top $(1) $(foreach lib,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),--lib $(lib)) \
  -D TME_USE_MACROS \
  --threads $(SYNTH_THREADS) --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
  --dont-use 'SDF*' --dont-use 'ICG*' --sdc $(5) --same-polarity \
  $(foreach unit,$(6),--keep $(unit)) \
  --stat $(4)/cells.txt -o $(4)/$(1).v $(3) -f $(2) > $(4)/synth.log 2>&1

# RESET PATHS
# The netlist is timed again as written with its constraints. resets.rpt
# holds the latest path from each reset port, the 20 latest endpoints behind
# the resets and the latest endpoint of the whole netlist. This timing has
# ideal clocks and no buffers on wide nets, so its slack runs below that of
# FLOW-040, and a reset path is read against the latest path of the same
# report. The check fails when a reset port has no timed path.
# $(1) target name, $(2) top, $(3) output folder, $(4) constraints, $(5) libraries
SYNTH_RESETS := rst_n presetn
SYNTH_RESET_REPORT = rm -f $(3)/resets.rpt && \
  gatesyn -e "$(foreach lib,$(5),read_liberty $(lib);) read_verilog $(3)/$(2).v; \
    link_design -as_written $(2); read_sdc $(4); \
    $(foreach port,$(SYNTH_RESETS),report_checks -from [get_ports $(port)] >> $(3)/resets.rpt;) \
    report_checks -from [get_ports {$(SYNTH_RESETS)}] -path_count 20 -format end >> $(3)/resets.rpt; \
    report_checks -format end >> $(3)/resets.rpt" \
    > $(3)/resets.log 2>&1 || { tail -5 $(3)/resets.log; echo "$(1): no reset report"; exit 1; }; \
  for port in $(SYNTH_RESETS); do \
    slack=$$(awk -v port=$$port '$$1 == "Startpoint" { found = ($$2 == port ",") } \
      found && $$2 == "slack" { print $$1; exit }' $(3)/resets.rpt); \
    [ -n "$$slack" ] || { echo "$(1): no timed path from $$port"; exit 1; }; \
    echo "$(1): as written, the latest path from $$port has $$slack ps of slack"; \
  done; \
  echo "$(1): as written, the latest path of all: $$(tail -1 $(3)/resets.rpt)"

# NETLIST SIMULATION
# The kit's cell models run without their specify blocks. Every register starts
# unknown: no random or zero start is asked for.
ASAP7_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_CELL_MODELS = $(sort $(wildcard $(ASAP7_CELL_DIR)/*RVT*.v)) $(ASAP7_CELL_DIR)/empty.v
NETLIST_SIM_THREADS ?= 2
SIM_THREADS = --threads $(NETLIST_SIM_THREADS)
# $(1) NAME=VALUE pairs: parameters of the top, or macros that give the netlist shell its configuration
SIM_PARAMS = $(foreach p,$(1),-G$(p))
NETLIST_DEFINES = $(foreach p,$(1),-D TME_NETLIST_$(p))
# $(1) top, $(2) sources and options
RTL_SIM = poppy sim $(SIM_THREADS) --top $(1) --seed 1 $(2)
NETLIST_SIM = poppy sim -nospecify $(SIM_THREADS) --top $(1) --seed 1 $(ASAP7_CELL_MODELS) $(2)
# Compile and elaborate only. The run is stopped at time 1, and the status
# file then ends with "timeout" and the time; a refused source leaves "refused".
# $(1) top, $(2) sources and options, $(3) status file
NETLIST_COMPILE = poppy sim -nospecify $(SIM_THREADS) --top $(1) --seed 1 -timeout 1 \
  --status $(3) --status-ended $(ASAP7_CELL_MODELS) $(2); grep -qx 'timeout [0-9]*' $(3)
# Top-level test template for dv/scripts/run_tests.py on a netlist: $(1) netlist sources and options
NETLIST_TEST_SIM = poppy sim -nospecify $(SIM_THREADS) --top {top} --seed {seed} -f {filelist} \
  {sources} $(ASAP7_CELL_MODELS) $(1) {params} {plusargs} {extra}
# The summary line of a synthesis log: $(1) output folder
SYNTH_SUMMARY = grep -h "^Note: \[FLOW-040\]" $(1)/synth.log | sed 's/^Note: \[FLOW-040\] //; s/, by an estimate.*//'
# A synthesis run passes only when its summary says that the clock is met and
# no clock was relaxed: $(1) target name, $(2) output folder
SYNTH_CHECK = summary=$$($(call SYNTH_SUMMARY,$(2))); \
  [ -n "$$summary" ] || { echo "$(1): no timing summary in the log"; exit 1; }; \
  echo "$(1): $$summary"; \
  ! grep -h "FLOW-042" $(2)/synth.log || { echo "$(1): a clock was relaxed"; exit 1; }; \
  case "$$summary" in *" is met "*) ;; *) echo "$(1): the clock is not met"; exit 1;; esac

# LAYOUT
# The stock flow runs on the router with a netlist from synthesis. syn/layout.mk
# fills in the unit, its parameters and its folders.
PNR_CORES ?= 3
PNR_SYNTH_THREADS ?= $(PNR_CORES)
# A unit with flat ports names its own top and sources in syn/layout.mk, and
# the others are laid out through their shells.
PNR_TOP = $(or $(PNR_TOP_$(1)),$(1)_layout)
PNR_SOURCES = $(or $(PNR_SOURCES_$(1)),-F $(MLSE_LIST) rtl/tme_dfe_prefix.sv rtl/tme_dfe.sv syn/pnr/$(1)_layout.sv)
# $(1) unit, $(2) parameters, $(3) output folder
PNR_SYNTH = gatesyn --top $(call PNR_TOP,$(1)) $(foreach lib,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),--lib $(lib)) \
  -D TME_USE_MACROS \
  --threads $(PNR_SYNTH_THREADS) --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
  --dont-use 'SDF*' --dont-use 'ICG*' --sdc syn/pnr/tme_layout.sdc --same-polarity \
  --stages $(3)/stages --stat $(3)/cells.txt -o $(3)/netlist.v $(2) \
  $(call PNR_SOURCES,$(1)) > $(3)/synth.log 2>&1
# $(1) unit, $(2) output folder, $(3) flow target, $(4) flow variables. The netlist and constraints
# are put in place as the flow's synthesis results, and -o keeps them. The
# flow's own steps race under make -j, so its make always runs them one by one.
PNR_RESULTS = $(abspath $(2))/results/asap7/$(1)/base
PNR_FLOW = mkdir -p $(call PNR_RESULTS,$(1),$(2)) && \
  cp -p $(2)/netlist.v $(call PNR_RESULTS,$(1),$(2))/1_2_yosys.v && \
  cp -p syn/pnr/tme_layout.sdc $(call PNR_RESULTS,$(1),$(2))/1_2_yosys.sdc && \
  $(MAKE) --no-print-directory -j 1 -f $(FLOW_HOME)/Makefile \
    -o $(call PNR_RESULTS,$(1),$(2))/1_2_yosys.v -o $(call PNR_RESULTS,$(1),$(2))/1_2_yosys.sdc \
    DESIGN_CONFIG=$(abspath syn/pnr/config.mk) DESIGN_NAME=$(call PNR_TOP,$(1)) DESIGN_NICKNAME=$(1) \
    WORK_HOME=$(abspath $(2)) SYNTH_NETLIST_FILES=$(abspath $(2))/netlist.v \
    OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=$(PNR_CORES) $(4) $(3) > $(2)/flow.log 2>&1

# LAYOUT EQUIVALENCE
# The routed netlist is proved against a reference written from the RTL. The
# checker refuses inputs in its working folder, so they lie in in/ below it.
# An undriven net in the reference is a fault of the shell, and is refused with
# the exit code of a refused golden (4), because under golden_x: free the
# checker cannot close an output that depends on it.
PNR_EQUIV_WALL ?= 1800
PNR_EQUIV_LIBS = $(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)
# $(1) unit, $(2) parameters, $(3) unit folder
PNR_EQUIV = rm -rf $(3)/equiv && mkdir -p $(3)/equiv/in && \
  gatesyn ref --top $(call PNR_TOP,$(1)) $(foreach lib,$(PNR_EQUIV_LIBS),--lib $(lib)) -D TME_USE_MACROS \
    --findings $(3)/equiv/findings.txt -o $(3)/equiv/in/ref.v $(2) $(call PNR_SOURCES,$(1)) \
    > $(3)/equiv/ref.log 2>&1 && \
  { ! grep '^undriven ' $(3)/equiv/findings.txt || exit 4; } && \
  cp $(call PNR_RESULTS,$(1),$(3))/6_final.v $(3)/equiv/in/routed.v && \
  { echo "input_paths:"; \
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
    echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
    echo "verilog_design1_top: '$(call PNR_TOP,$(1))'"; \
    echo "verilog_design2_top: '$(call PNR_TOP,$(1))'"; \
    echo "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach lib,$(PNR_EQUIV_LIBS),'$(lib)'))]"; \
    echo "mode: replace"; \
    echo "golden_x: free"; \
    echo "coarse_cells: true"; \
    echo "clock: ['clk']"; \
    echo "hints: ['$(abspath $(3))/stages']"; \
    echo "budget_wall_s: $(PNR_EQUIV_WALL)"; \
    echo "threads: $(PNR_CORES)"; \
    echo "report_json: 'report.json'"; \
  } > $(3)/equiv/job.yaml && \
  cd $$(realpath $(3)/equiv) && eqcheck --config job.yaml > equiv.log 2>&1
comma := ,
