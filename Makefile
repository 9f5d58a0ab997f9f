# Thames-EDC build and test entry points.

BUILD_DIR ?= build
DFE_LIST := rtl/tme_edc_dfe.f
MLSE_LIST := rtl/tme_edc_mlse.f

include tools/tools.mk
-include dv/tests.mk
-include dv/netlist.mk
-include syn/layout.mk

# Configurations checked by lint and elab: product, smallest layout, T/2 and narrow widths
LINT_CONFIGS := \
  P=100,NTAPS=31,ADC_W=8,COEF_W=12,SPS=1,MAX_POS=8 \
  P=8,NTAPS=31,ADC_W=8,COEF_W=12,SPS=1,MAX_POS=8 \
  P=16,NTAPS=15,ADC_W=6,COEF_W=8,SPS=2,MAX_POS=4

.PHONY: all ci tools-check lint elab formal synth mutants test-units clean lint-mlse-unit synth-mlse-unit

all: lint test elab

# CONTINUOUS INTEGRATION
ci: tools-check lint test elab mutants formal coverage

tools-check:
	@for tool in verilator slang verible-verilog-format python3 cc sby $(TOOL_COMMANDS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# The MLSE build at the product, the smallest layout and T/2
MLSE_LINT_CONFIGS := \
  P=100,NTAPS=31,ADC_W=8,COEF_W=12,SPS=1,MAX_POS=8,BUILD=1,MLSE_BLOCK=50,MLSE_ACQ=16,MLSE_TB=16 \
  P=8,NTAPS=31,ADC_W=8,COEF_W=12,SPS=1,MAX_POS=8,BUILD=1,MLSE_BLOCK=4,MLSE_ACQ=16,MLSE_TB=16 \
  P=16,NTAPS=15,ADC_W=6,COEF_W=8,SPS=2,MAX_POS=4,BUILD=1,MLSE_BLOCK=8,MLSE_ACQ=16,MLSE_TB=16

# LINT
lint:
	@unformatted=$$(for file in rtl/*.sv; do \
	  verible-verilog-format $$file | cmp -s - $$file || echo $$file; \
	done); \
	if [ -n "$$unformatted" ]; then echo "lint: the formatter would change" $$unformatted; exit 1; fi
	@set -e; for cfg in $(LINT_CONFIGS); do \
	  args=$$(echo $$cfg | tr ',' '\n' | sed 's/^/-G/' | tr '\n' ' '); \
	  echo "lint verilator $$cfg"; \
	  verilator --lint-only -Wall --top-module tme_edc $$args -F $(DFE_LIST); \
	  echo "lint slang $$cfg"; \
	  slang --top tme_edc -Werror $$args -F $(DFE_LIST) > /dev/null; \
	done
	@set -e; for cfg in $(MLSE_LINT_CONFIGS); do \
	  args=$$(echo $$cfg | tr ',' '\n' | sed 's/^/-G/' | tr '\n' ' '); \
	  echo "lint verilator $$cfg"; \
	  verilator --lint-only -Wall --top-module tme_edc $$args -F $(MLSE_LIST); \
	  echo "lint slang $$cfg"; \
	  slang --top tme_edc -Werror $$args -F $(MLSE_LIST) > /dev/null; \
	done
	@echo "lint: passed"

# ELABORATION
elab:
	@mkdir -p $(BUILD_DIR)/elab
	@set -e; for cfg in $(LINT_CONFIGS); do \
	  args=$$(echo $$cfg | tr ',' '\n' | sed 's/^/-G /' | tr '\n' ' '); \
	  echo "elab $$cfg"; \
	  $(call ELAB,$(DFE_LIST),$$args); \
	done
	@set -e; for cfg in $(MLSE_LINT_CONFIGS); do \
	  args=$$(echo $$cfg | tr ',' '\n' | sed 's/^/-G /' | tr '\n' ' '); \
	  echo "elab $$cfg"; \
	  $(call ELAB,$(MLSE_LIST),$$args); \
	done
	@echo "elab: passed"

# UNIT TESTS
# The model self-test and the unit testbenches run before the top-level tests.
test: test-units

test-units:
	@mkdir -p $(BUILD_DIR)/units
	cc -O2 -std=c11 -Wall -Werror dv/model/tme_model.c dv/model/tme_wiener.c \
	  dv/model/tme_model_selftest.c -lm -o $(BUILD_DIR)/units/model_selftest
	$(BUILD_DIR)/units/model_selftest
	$(call SIM_UNIT,tb_tme_dfe_prefix,rtl/tme_pkg.sv rtl/tme_dfe_prefix.sv dv/tb/tb_tme_dfe_prefix.sv) \
	  > $(BUILD_DIR)/units/dfe_prefix.log 2>&1 || { tail -20 $(BUILD_DIR)/units/dfe_prefix.log; exit 1; }
	@tail -1 $(BUILD_DIR)/units/dfe_prefix.log
	$(call SIM_UNIT,tb_tme_mon_snr,rtl/tme_pkg.sv rtl/tme_slicer_sum_tree.sv rtl/tme_mon_snr.sv dv/tb/tb_tme_mon_snr.sv) \
	  > $(BUILD_DIR)/units/mon_snr.log 2>&1 || { tail -20 $(BUILD_DIR)/units/mon_snr.log; exit 1; }
	@tail -1 $(BUILD_DIR)/units/mon_snr.log
	$(call SIM_UNIT,tb_tme_slicer_search,rtl/tme_pkg.sv rtl/tme_slicer_search.sv dv/tb/tb_tme_slicer_search.sv) \
	  > $(BUILD_DIR)/units/slicer_search.log 2>&1 || { tail -20 $(BUILD_DIR)/units/slicer_search.log; exit 1; }
	@tail -1 $(BUILD_DIR)/units/slicer_search.log
	$(call SIM_UNIT,tb_tme_mlse,-f dv/tb/tb_tme_mlse.f) \
	  > $(BUILD_DIR)/units/mlse.log 2>&1 || { tail -20 $(BUILD_DIR)/units/mlse.log; exit 1; }
	@tail -1 $(BUILD_DIR)/units/mlse.log

# MUTANTS
# Deliberate test bugs from dv/mutants.tsv, each run on a copy of rtl/.
mutants:
	python3 dv/scripts/mutants.py --build-dir $(BUILD_DIR) run $(MUTANT_ARGS)

# FORMAL
# Each proof is a folder name, its script and its task. A proof passes only
# when its status file reads PASS, so a failed or undecided proof stops here.
FORMAL_PROOFS := dfe_serial:tme_dfe_serial.sby:prove \
  mlse_banks:tme_mlse_banks.sby:bmc

formal:
	@mkdir -p $(BUILD_DIR)/formal
	@set -e; for proof in $(FORMAL_PROOFS); do \
	  name=$${proof%%:*}; rest=$${proof#*:}; script=$${rest%%:*}; task=$${rest#*:}; \
	  folder=$(abspath $(BUILD_DIR))/formal/$$name; \
	  start=$$(date +%s); \
	  (cd dv/formal && sby -f $$script -d $$folder $$task) > $(BUILD_DIR)/formal/$$name.log 2>&1 || true; \
	  status=$$(cat $$folder/status 2>/dev/null || echo MISSING); \
	  echo "formal $$name: $$status in $$(( $$(date +%s) - start )) s"; \
	  case "$$status" in PASS*) ;; *) tail -20 $(BUILD_DIR)/formal/$$name.log; exit 1;; esac; \
	done
	@echo "formal: passed"

# SYNTHESIS
SYNTH_CONFIGS := p100 p8 mlse-p100 mlse-p8
SYNTH_PARAMS_p100 := P=100 NTAPS=31 ADC_W=8 COEF_W=12 SPS=1 MAX_POS=8
SYNTH_PARAMS_p8 := P=8 NTAPS=31 ADC_W=8 COEF_W=12 SPS=1 MAX_POS=8
SYNTH_PARAMS_mlse-p100 := $(SYNTH_PARAMS_p100) BUILD=1 MLSE_BLOCK=50 MLSE_ACQ=16 MLSE_TB=16
SYNTH_PARAMS_mlse-p8 := $(SYNTH_PARAMS_p8) BUILD=1 MLSE_BLOCK=4 MLSE_ACQ=16 MLSE_TB=16

# File list and decision unit of each build
SYNTH_LIST_p100 := $(DFE_LIST)
SYNTH_LIST_p8 := $(DFE_LIST)
SYNTH_LIST_mlse-p100 := $(MLSE_LIST)
SYNTH_LIST_mlse-p8 := $(MLSE_LIST)
SYNTH_DECISION_p100 := tme_dfe
SYNTH_DECISION_p8 := tme_dfe
SYNTH_DECISION_mlse-p100 := tme_mlse
SYNTH_DECISION_mlse-p8 := tme_mlse

synth: $(addprefix synth-,$(SYNTH_CONFIGS))

synth-%:
	@mkdir -p $(BUILD_DIR)/synth/$*
	$(call SYNTH,$(SYNTH_LIST_$*),$(foreach p,$(SYNTH_PARAMS_$*),-G $(p)),$(BUILD_DIR)/synth/$*,$(SYNTH_DECISION_$*))
	@grep -h "FLOW-040" $(BUILD_DIR)/synth/$*/synth.log || (echo "synth-$*: no timing summary in the log"; exit 1)

# MLSE DETECTOR ALONE
# The detector has interface ports, so a flat shell is the top for lint and synthesis.
MLSE_UNIT_LIST := dv/lint/tme_mlse_flat.f
MLSE_UNIT_CONFIGS := P=8,MLSE_BLOCK=4 P=100,MLSE_BLOCK=50 \
  P=16,MLSE_BLOCK=2,MLSE_ACQ=1,MLSE_TB=32,ADC_W=6

lint-mlse-unit:
	@set -e; for cfg in $(MLSE_UNIT_CONFIGS); do \
	  args=$$(echo $$cfg | tr ',' '\n' | sed 's/^/-G/' | tr '\n' ' '); \
	  echo "lint verilator $$cfg"; \
	  verilator --lint-only -Wall --top-module tme_mlse_flat $$args dv/lint/tme_mlse_flat.vlt \
	    -f $(MLSE_UNIT_LIST); \
	  echo "lint slang $$cfg"; \
	  slang --top tme_mlse_flat -Werror $$args -f $(MLSE_UNIT_LIST) > /dev/null; \
	done
	@echo "lint-mlse-unit: passed"

synth-mlse-unit:
	@mkdir -p $(BUILD_DIR)/synth/mlse_p8
	$(call SYNTH_UNIT,tme_mlse_flat,$(MLSE_UNIT_LIST),-G P=8 -G MLSE_BLOCK=4,$(BUILD_DIR)/synth/mlse_p8,syn/tme_mlse_flat.sdc,tme_mlse)
	@grep -h "FLOW-040" $(BUILD_DIR)/synth/mlse_p8/synth.log || (echo "synth-mlse-unit: no timing summary in the log"; exit 1)

clean:
	rm -rf $(BUILD_DIR)
