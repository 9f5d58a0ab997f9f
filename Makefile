# Thames-EDC build and test entry points.

BUILD_DIR ?= build
DFE_LIST := rtl/tme_edc_dfe.f
MLSE_LIST := rtl/tme_edc_mlse.f
CDR_LIST ?= rtl/tme_cdr.f
RSFEC_LIST ?= rtl/tme_rsfec.f

include tools/tools.mk
-include dv/tests.mk
-include dv/netlist.mk
-include syn/layout.mk

# Configurations checked by lint and elab: product, smallest layout, T/2 and narrow widths
LINT_CONFIGS := \
  P=100,NTAPS=31,ADC_W=8,COEF_W=12,SPS=1,MAX_POS=8 \
  P=8,NTAPS=31,ADC_W=8,COEF_W=12,SPS=1,MAX_POS=8 \
  P=16,NTAPS=15,ADC_W=6,COEF_W=8,SPS=2,MAX_POS=4

.PHONY: all ci tools-check flow-check lint elab formal formal-sim-cdr_loop synth mutants test-units clean lint-mlse-unit synth-mlse-unit \
  lint-cdr elab-cdr synth-cdr lint-rsfec elab-rsfec synth-rsfec test-units-rsfec

all: lint test elab

# CONTINUOUS INTEGRATION
# The stages run side by side under one make job server with a slot per core,
# and every build, test, mutant row and proof takes a slot of it. Each stage
# writes its own log in build/ci. Coverage starts first, because its C++ builds
# are the longest path.
CORES := $(or $(shell nproc 2> /dev/null),1)
CI_DIR := $(BUILD_DIR)/ci
CI_STAGES := coverage mutants formal test lint elab

ci: tools-check
	@rm -rf $(CI_DIR); mkdir -p $(CI_DIR)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -j $(CORES) $(addprefix ci-,$(CI_STAGES)); \
	failed=0; \
	for stage in $(CI_STAGES); do \
	  read code seconds < $(CI_DIR)/$$stage.status || { code=1; seconds=0; }; \
	  case $$stage in \
	    test) pattern='^[0-9]+ passed, [0-9]+ failed$$'; lines=1;; \
	    coverage) pattern='^coverage: (lines|cover points)'; lines=2;; \
	    *) pattern="^$$stage: [0-9]"; lines=1;; \
	  esac; \
	  count=$$(grep -E "$$pattern" $(CI_DIR)/$$stage.log | tail -$$lines | tr '\n' ' '); \
	  if [ "$$code" != 0 ] || [ -z "$$count" ]; then \
	    failed=$$((failed + 1)); result=FAIL; \
	    echo "$$stage failed, the end of $(CI_DIR)/$$stage.log:"; tail -25 $(CI_DIR)/$$stage.log; \
	  else result=PASS; fi; \
	  echo "$$stage $$result $$seconds $${count:-no count line in the log}" >> $(CI_DIR)/summary.txt; \
	done; \
	echo; printf "%-9s %-6s %7s  %s\n" stage result time count; \
	while read stage result seconds count; do \
	  printf "%-9s %-6s %5s s  %s\n" $$stage $$result $$seconds "$$count"; \
	done < $(CI_DIR)/summary.txt; \
	echo "ci: $$(( $(words $(CI_STAGES)) - failed )) of $(words $(CI_STAGES)) stages passed in $$(( $$(date +%s) - start )) s on $(CORES) cores"; \
	times > $(CI_DIR)/times.txt; \
	echo "ci: user and system time of the stages: $$(tail -1 $(CI_DIR)/times.txt)"; \
	[ $$failed -eq 0 ]

# One stage with its log, exit code and wall time
ci-%:
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory $* > $(CI_DIR)/$*.log 2>&1; \
	echo "$$? $$(( $$(date +%s) - start ))" > $(CI_DIR)/$*.status

# TOOLS
# Every command that a target runs, by the targets that run it. The simulator,
# synthesis, the router and the equivalence checker are TOOL_COMMANDS of
# tools/tools.mk, and the synthesis libraries and the layout flow lie under
# FLOW_HOME.
TOOLS_BUILD := python3 nproc realpath
TOOLS_LINT := verible-verilog-format verilator slang cmp
TOOLS_TEST := cc perl
TOOLS_COVERAGE := verilator_coverage gcc c++ awk
TOOLS_FORMAL := sby yosys yosys-smtbmc bitwuzla
TOOLS_MUTANTS := shuf git eqy
# The layout flow merges the GDS with KLayout and times each step with GNU time.
TOOLS_LAYOUT := klayout time
ALL_TOOLS := $(sort $(TOOLS_BUILD) $(TOOLS_LINT) $(TOOLS_TEST) $(TOOLS_COVERAGE) $(TOOLS_FORMAL) \
  $(TOOLS_MUTANTS) $(TOOLS_LAYOUT) $(TOOL_COMMANDS))

tools-check:
	@missing=; \
	for tool in $(ALL_TOOLS); do \
	  command -v $$tool > /dev/null || missing="$$missing $$tool"; \
	done; \
	python3 -c 'import numpy' 2> /dev/null || missing="$$missing python3-numpy"; \
	[ -z "$$missing" ] || { echo "missing tools:$$missing"; exit 1; }; \
	echo "tools-check: $(words $(ALL_TOOLS)) commands and NumPy found"

# Synthesis, layout and the netlist runs also need the cell libraries and the
# layout flow, which the CI stages do not use.
flow-check: tools-check
	@[ -f "$(FLOW_HOME)/Makefile" ] || { echo "flow-check: FLOW_HOME does not hold the layout flow"; exit 1; }

# The MLSE build at the product, the smallest layout and T/2
MLSE_LINT_CONFIGS := \
  P=100,NTAPS=31,ADC_W=8,COEF_W=12,SPS=1,MAX_POS=8,BUILD=1,MLSE_BLOCK=50,MLSE_ACQ=16,MLSE_TB=16 \
  P=8,NTAPS=31,ADC_W=8,COEF_W=12,SPS=1,MAX_POS=8,BUILD=1,MLSE_BLOCK=4,MLSE_ACQ=16,MLSE_TB=16 \
  P=16,NTAPS=15,ADC_W=6,COEF_W=8,SPS=2,MAX_POS=4,BUILD=1,MLSE_BLOCK=8,MLSE_ACQ=16,MLSE_TB=16

# The clock-recovery block at the product, the smallest layout, T/2 with narrow samples
# and the MLSE build
CDR_LINT_CONFIGS := P=100,SPS=1,ADC_W=8 P=8,SPS=1,ADC_W=8 P=16,SPS=2,ADC_W=6 P=100,SPS=1,ADC_W=8,BUILD=1
CDR_CHECKERS := dv/checkers/tme_cdr_ted_checker.sv dv/checkers/tme_cdr_freq_checker.sv \
  dv/checkers/tme_cdr_loop_checker.sv dv/checkers/tme_cdr_lock_checker.sv \
  dv/checkers/tme_cdr_csr_checker.sv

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
	@$(MAKE) --no-print-directory lint-cdr
	@$(MAKE) --no-print-directory lint-rsfec
	@echo "lint: $(words $(wildcard rtl/*.sv)) RTL files formatted, $(words $(LINT_CONFIGS) $(MLSE_LINT_CONFIGS) $(CDR_LINT_CONFIGS) $(RSFEC_LINT_CONFIGS)) configurations passed"

# The clock-recovery top is linted with its bound checkers.
lint-cdr:
	@set -e; for cfg in $(CDR_LINT_CONFIGS); do \
	  args=$$(echo $$cfg | tr ',' '\n' | sed 's/^/-G/' | tr '\n' ' '); \
	  echo "lint verilator tme_cdr $$cfg"; \
	  verilator --lint-only -Wall --top-module tme_cdr $$args dv/lint/tme_cdr.vlt \
	    -F $(CDR_LIST) $(CDR_CHECKERS); \
	  echo "lint slang tme_cdr $$cfg"; \
	  slang --top tme_cdr -Werror $$args -F $(CDR_LIST) $(CDR_CHECKERS) > /dev/null; \
	done
	@echo "lint-cdr: $(words $(CDR_LINT_CONFIGS)) configurations passed"

# The decoder is linted with its bound checkers, at the product, the smallest
# and the largest P, and with narrow monitor counters.
RSFEC_LINT_CONFIGS := P=100,CNT_W=48 P=8,CNT_W=48 P=128,CNT_W=8 P=16,CNT_W=32
RSFEC_CHECKERS = $(sort $(wildcard dv/checkers/tme_rsfec_*_checker.sv))

lint-rsfec:
	@set -e; for cfg in $(RSFEC_LINT_CONFIGS); do \
	  args=$$(echo $$cfg | tr ',' '\n' | sed 's/^/-G/' | tr '\n' ' '); \
	  echo "lint verilator tme_rsfec $$cfg"; \
	  verilator --lint-only -Wall --top-module tme_rsfec $$args dv/lint/tme_rsfec.vlt -F $(RSFEC_LIST) \
	    $(RSFEC_CHECKERS); \
	  echo "lint slang tme_rsfec $$cfg"; \
	  slang --top tme_rsfec -Werror $$args -F $(RSFEC_LIST) $(RSFEC_CHECKERS) > /dev/null; \
	done
	@echo "lint-rsfec: $(words $(RSFEC_LINT_CONFIGS)) configurations passed"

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
	@$(MAKE) --no-print-directory elab-cdr
	@$(MAKE) --no-print-directory elab-rsfec
	@echo "elab: $(words $(LINT_CONFIGS) $(MLSE_LINT_CONFIGS) $(CDR_LINT_CONFIGS) $(RSFEC_LINT_CONFIGS)) configurations passed"

elab-cdr:
	@set -e; for cfg in $(CDR_LINT_CONFIGS); do \
	  args=$$(echo $$cfg | tr ',' '\n' | sed 's/^/-G /' | tr '\n' ' '); \
	  echo "elab tme_cdr $$cfg"; \
	  $(call ELAB,$(CDR_LIST),$$args,tme_cdr); \
	done
	@echo "elab-cdr: $(words $(CDR_LINT_CONFIGS)) configurations passed"

elab-rsfec:
	@set -e; for cfg in $(RSFEC_LINT_CONFIGS); do \
	  args=$$(echo $$cfg | tr ',' '\n' | sed 's/^/-G /' | tr '\n' ' '); \
	  echo "elab tme_rsfec $$cfg"; \
	  $(call ELAB,$(RSFEC_LIST),$$args,tme_rsfec); \
	done
	@echo "elab-rsfec: $(words $(RSFEC_LINT_CONFIGS)) configurations passed"

# UNIT TESTS
# The model self-test and the unit testbenches run before the top-level tests.
test: test-units

test-units: test-units-rsfec

# The decoder's model self-test and the testbenches of its solver and its
# Chien search
RSFEC_UNIT_SOURCES_tb_tme_rsfec_kes = rtl/tme_gf_pkg.sv rtl/tme_rsfec_pkg.sv rtl/tme_rsfec_synd_if.sv \
  rtl/tme_rsfec_key_if.sv $(sort $(wildcard rtl/tme_rsfec_kes*.sv)) dv/checkers/tme_rsfec_kes_checker.sv \
  dv/tb/tb_tme_rsfec_kes.sv
RSFEC_UNIT_SOURCES_tb_tme_rsfec_chien = rtl/tme_gf_pkg.sv rtl/tme_rsfec_pkg.sv rtl/tme_rsfec_key_if.sv \
  rtl/tme_rsfec_result_if.sv $(sort $(wildcard rtl/tme_rsfec_chien*.sv rtl/tme_rsfec_inverse*.sv)) \
  dv/checkers/tme_rsfec_chien_checker.sv dv/tb/tb_tme_rsfec_chien.sv
RSFEC_UNIT_BENCHES := tb_tme_rsfec_kes tb_tme_rsfec_chien

test-units-rsfec:
	@mkdir -p $(BUILD_DIR)/units
	cc -O2 -std=c11 -Wall -Werror dv/model/tme_rsfec_model.c dv/model/tme_rsfec_model_selftest.c \
	  -o $(BUILD_DIR)/units/rsfec_model_selftest
	$(BUILD_DIR)/units/rsfec_model_selftest
	@set -e; for bench in $(RSFEC_UNIT_BENCHES); do \
	  log=$(BUILD_DIR)/units/$$bench.log; \
	  case $$bench in \
	    tb_tme_rsfec_kes) sources="$(RSFEC_UNIT_SOURCES_tb_tme_rsfec_kes)";; \
	    *) sources="$(RSFEC_UNIT_SOURCES_tb_tme_rsfec_chien)";; \
	  esac; \
	  $(call SIM_UNIT,$$bench,$$sources) > $$log 2>&1 || { tail -20 $$log; exit 1; }; \
	  grep -q "^$$bench: PASS" $$log || { echo "$$bench: no PASS line"; tail -5 $$log; exit 1; }; \
	  grep "^$$bench: " $$log | tail -2; \
	done

test-units:
	@mkdir -p $(BUILD_DIR)/units
	cc -O2 -std=c11 -Wall -Werror dv/model/tme_model.c dv/model/tme_wiener.c \
	  dv/model/tme_model_selftest.c -lm -o $(BUILD_DIR)/units/model_selftest
	$(BUILD_DIR)/units/model_selftest
	cc -O2 -std=c11 -Wall -Werror dv/model/tme_pi_adc.c dv/model/tme_pi_adc_selftest.c -lm \
	  -o $(BUILD_DIR)/units/pi_adc_selftest
	$(BUILD_DIR)/units/pi_adc_selftest $(BUILD_DIR)/units
	python3 dv/scripts/tme_channel.py --out $(BUILD_DIR)/units --case wf_clean_pam4 --sps 2 \
	  > $(BUILD_DIR)/units/pi_adc_record.log 2>&1 || { tail -5 $(BUILD_DIR)/units/pi_adc_record.log; exit 1; }
	$(call SIM_UNIT,tb_tme_pi_adc,dv/tb/tme_tb_pi_adc.sv dv/tb/tb_tme_pi_adc.sv dv/model/tme_pi_adc.c \
	  +record=$(BUILD_DIR)/units/wf_clean_pam4.wfm) > $(BUILD_DIR)/units/pi_adc.log 2>&1 \
	  || { tail -20 $(BUILD_DIR)/units/pi_adc.log; exit 1; }
	@grep -q "^tb_tme_pi_adc: PASS" $(BUILD_DIR)/units/pi_adc.log || { tail -5 $(BUILD_DIR)/units/pi_adc.log; exit 1; }
	@grep "^tb_tme_pi_adc: [0-9]" $(BUILD_DIR)/units/pi_adc.log
	python3 dv/scripts/tme_loop_model.py --self-test --record $(BUILD_DIR)/units/wf_clean_pam4.wfm \
	  > $(BUILD_DIR)/units/loop_model.log 2>&1 \
	  || { tail -20 $(BUILD_DIR)/units/loop_model.log; exit 1; }
	@echo "loop model self-test: $$(grep -c '^ok' $(BUILD_DIR)/units/loop_model.log) checks passed"
	cc -O2 -std=c11 -Wall -Werror dv/model/tme_cdr_model.c dv/model/tme_cdr_model_selftest.c \
	  -o $(BUILD_DIR)/units/cdr_model_selftest
	$(BUILD_DIR)/units/cdr_model_selftest
	$(call SIM_UNIT,tb_tme_dfe_prefix,rtl/tme_pkg.sv rtl/tme_dfe_prefix.sv dv/tb/tb_tme_dfe_prefix.sv) \
	  > $(BUILD_DIR)/units/dfe_prefix.log 2>&1 || { tail -20 $(BUILD_DIR)/units/dfe_prefix.log; exit 1; }
	@tail -1 $(BUILD_DIR)/units/dfe_prefix.log
	$(call SIM_UNIT,tb_tme_slicer_train,rtl/tme_pkg.sv rtl/tme_train_if.sv rtl/tme_slicer_prbs_first.sv \
	  rtl/tme_slicer_sum_tree.sv rtl/tme_slicer_train.sv dv/tb/tb_tme_slicer_train.sv) \
	  > $(BUILD_DIR)/units/slicer_train.log 2>&1 || { tail -20 $(BUILD_DIR)/units/slicer_train.log; exit 1; }
	@grep -q "^tb_tme_slicer_train: PASS" $(BUILD_DIR)/units/slicer_train.log || { tail -5 $(BUILD_DIR)/units/slicer_train.log; exit 1; }
	@grep "^tb_tme_slicer_train: [0-9]" $(BUILD_DIR)/units/slicer_train.log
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
	python3 dv/scripts/mutants.py --build-dir $(BUILD_DIR) run --jobs $(CORES) $(MUTANT_ARGS)

# FORMAL
# Each proof is a folder name, its script and its task, and runs as a target of
# its own so that the proofs run side by side under make -j. A proof passes only
# when its status file reads PASS, so a failed or undecided proof fails here.
FORMAL_PROOFS := dfe_serial:tme_dfe_serial.sby:prove \
  mlse_banks:tme_mlse_banks.sby:bmc \
  cdr_loop:tme_cdr_loop.sby:prove \
  cdr_slew:tme_cdr_slew.sby:bmc \
  cdr_slew_cover:tme_cdr_slew.sby:cover \
  rsfec_align:tme_rsfec_align.sby:prove \
  rsfec_align_p64:tme_rsfec_align.sby:prove_p64 \
  rsfec_align_cover:tme_rsfec_align.sby:cover \
  rsfec_align_cover_p128:tme_rsfec_align.sby:cover_p128 \
  rsfec_buffer:tme_rsfec_buffer.sby:prove \
  rsfec_buffer_p64:tme_rsfec_buffer.sby:prove_p64 \
  rsfec_buffer_cover_p64:tme_rsfec_buffer.sby:cover_p64 \
  rsfec_offset:tme_rsfec_offset.sby:prove \
  rsfec_offset_cover:tme_rsfec_offset.sby:cover
FORMAL_NAMES := $(foreach proof,$(FORMAL_PROOFS),$(firstword $(subst :, ,$(proof))))

formal:
	@rm -rf $(BUILD_DIR)/formal; mkdir -p $(BUILD_DIR)/formal
	@$(MAKE) --no-print-directory -k $(addprefix formal-,$(FORMAL_NAMES)) formal-sim-cdr_loop \
	  $(addprefix formal-sim-rsfec_,$(RSFEC_FORMAL_SIMS)); \
	passed=$$(cat $(foreach name,$(FORMAL_NAMES),$(BUILD_DIR)/formal/$(name)/status) 2> /dev/null \
	  | grep -c "^PASS"); \
	simulated=$$(cat $(BUILD_DIR)/formal/sim_cdr_loop.status 2> /dev/null || echo MISSING); \
	decoder=$$(cat $(foreach name,$(RSFEC_FORMAL_SIMS),$(BUILD_DIR)/formal/sim_rsfec_$(name).status) \
	  2> /dev/null | grep -c "^PASS"); \
	echo "formal: $$passed of $(words $(FORMAL_NAMES)) proofs passed, loop checker in the simulator $$simulated," \
	  "$$decoder of $(words $(RSFEC_FORMAL_SIMS)) decoder proof benches passed in the simulator"; \
	[ $$passed -eq $(words $(FORMAL_NAMES)) ] && [ "$$simulated" = PASS ] \
	  && [ $$decoder -eq $(words $(RSFEC_FORMAL_SIMS)) ]

# The loop's proof properties are also the concurrent assertions of its bound
# checker, which runs here on random stimulus in the simulator.
FORMAL_SIM_SOURCES := rtl/tme_cdr_pkg.sv rtl/tme_cdr_cfg_if.sv rtl/tme_cdr_sums_if.sv \
  rtl/tme_cdr_state_if.sv rtl/tme_cdr_loop.sv dv/checkers/tme_cdr_loop_checker.sv \
  dv/formal/tb_tme_cdr_loop_sva.sv

formal-sim-cdr_loop:
	@mkdir -p $(BUILD_DIR)/formal
	@start=$$(date +%s); log=$(BUILD_DIR)/formal/sim_cdr_loop.log; \
	$(call SIM_UNIT,tb_tme_cdr_loop_sva,$(FORMAL_SIM_SOURCES)) > $$log 2>&1; status=$$?; \
	counts=$$(grep -h "^tb_tme_cdr_loop_sva: [0-9]* cycles" $$log); \
	if [ $$status -eq 0 ] && [ -n "$$counts" ]; then verdict=PASS; else verdict=FAIL; fi; \
	echo $$verdict > $(BUILD_DIR)/formal/sim_cdr_loop.status; \
	echo "formal sim_cdr_loop: $$verdict in $$(( $$(date +%s) - start )) s, $${counts#*: }"; \
	[ $$verdict = PASS ] || { tail -20 $$log; exit 1; }

# Each decoder proof has a bench that runs its properties as concurrent
# assertions on random stimulus, with the bound checkers of its units.
RSFEC_FORMAL_SIMS := align align_p64 buffer buffer_p64 offset
RSFEC_FORMAL_COMMON := rtl/tme_gf_pkg.sv rtl/tme_rsfec_pkg.sv rtl/tme_rsfec_word_if.sv
RSFEC_FORMAL_SOURCES_align := $(RSFEC_FORMAL_COMMON) rtl/tme_rsfec_lock_if.sv rtl/tme_rsfec_align.sv \
  dv/checkers/tme_rsfec_align_checker.sv
RSFEC_FORMAL_SOURCES_align_p64 := -G P=64 $(RSFEC_FORMAL_SOURCES_align)
RSFEC_FORMAL_SOURCES_buffer := $(RSFEC_FORMAL_COMMON) rtl/tme_rsfec_cfg_if.sv rtl/tme_rsfec_result_if.sv \
  rtl/tme_rsfec_lock_if.sv rtl/tme_rsfec_status_if.sv rtl/tme_ram_1r1w.sv rtl/tme_rsfec_correct.sv \
  dv/checkers/tme_rsfec_correct_checker.sv
RSFEC_FORMAL_SOURCES_buffer_p64 := -G P=64 $(RSFEC_FORMAL_SOURCES_buffer)
RSFEC_FORMAL_SOURCES_offset := $(RSFEC_FORMAL_COMMON) rtl/tme_rsfec_synd_if.sv rtl/tme_rsfec_key_if.sv \
  rtl/tme_rsfec_result_if.sv rtl/tme_rsfec_syndrome.sv rtl/tme_rsfec_kes_solver.sv rtl/tme_rsfec_kes.sv \
  rtl/tme_rsfec_inverse.sv rtl/tme_rsfec_chien_eval.sv rtl/tme_rsfec_chien_list.sv rtl/tme_rsfec_chien.sv \
  dv/checkers/tme_rsfec_syndrome_checker.sv dv/checkers/tme_rsfec_kes_checker.sv \
  dv/checkers/tme_rsfec_chien_checker.sv

formal-sim-rsfec_%:
	@mkdir -p $(BUILD_DIR)/formal
	@start=$$(date +%s); bench=tb_tme_rsfec_$(firstword $(subst _, ,$*))_sva; \
	log=$(BUILD_DIR)/formal/sim_rsfec_$*.log; \
	$(call SIM_UNIT,$$bench,$(RSFEC_FORMAL_SOURCES_$*) dv/formal/$$bench.sv) > $$log 2>&1; \
	status=$$?; counts=$$(grep -h "^$$bench: [0-9]* cycles" $$log); \
	if [ $$status -eq 0 ] && [ -n "$$counts" ]; then verdict=PASS; else verdict=FAIL; fi; \
	echo $$verdict > $(BUILD_DIR)/formal/sim_rsfec_$*.status; \
	echo "formal sim_rsfec_$*: $$verdict in $$(( $$(date +%s) - start )) s, $${counts#*: }"; \
	[ $$verdict = PASS ] || { tail -20 $$log; exit 1; }

formal-%:
	@proof=$(filter $*:%,$(FORMAL_PROOFS)); rest=$${proof#*:}; script=$${rest%%:*}; task=$${rest#*:}; \
	folder=$(abspath $(BUILD_DIR))/formal/$*; \
	start=$$(date +%s); \
	(cd dv/formal && sby -f $$script -d $$folder $$task) > $(BUILD_DIR)/formal/$*.log 2>&1; \
	status=$$(cat $$folder/status 2> /dev/null || echo MISSING); \
	echo "formal $*: $$status in $$(( $$(date +%s) - start )) s"; \
	case "$$status" in PASS*) ;; *) tail -20 $(BUILD_DIR)/formal/$*.log; exit 1;; esac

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

synth: $(addprefix synth-,$(SYNTH_CONFIGS)) synth-cdr synth-rsfec

synth-%: flow-check
	@mkdir -p $(BUILD_DIR)/synth/$*
	$(call SYNTH,$(SYNTH_LIST_$*),$(foreach p,$(SYNTH_PARAMS_$*),-G $(p)),$(BUILD_DIR)/synth/$*,$(SYNTH_DECISION_$*))
	@$(call SYNTH_RESET_REPORT,synth-$*,tme_edc,$(BUILD_DIR)/synth/$*,syn/tme_edc.sdc,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS))
	@$(call SYNTH_CHECK,synth-$*,$(BUILD_DIR)/synth/$*)

# CLOCK RECOVERY
# The block alone at the product size and at the smallest, its units kept for
# the cell report.
CDR_SYNTH_CONFIGS := p100 p8
CDR_SYNTH_PARAMS_p100 := P=100 SPS=1 ADC_W=8
CDR_SYNTH_PARAMS_p8 := P=8 SPS=1 ADC_W=8

synth-cdr: $(addprefix synth-cdr-,$(CDR_SYNTH_CONFIGS))

synth-cdr-%: flow-check
	@mkdir -p $(BUILD_DIR)/synth/cdr-$*
	$(call SYNTH_CDR,$(CDR_LIST),$(foreach p,$(CDR_SYNTH_PARAMS_$*),-G $(p)),$(BUILD_DIR)/synth/cdr-$*)
	@$(call SYNTH_RESET_REPORT,synth-cdr-$*,tme_cdr,$(BUILD_DIR)/synth/cdr-$*,syn/tme_cdr.sdc,$(ASAP7_SLOW_LIBS))
	@$(call SYNTH_CHECK,synth-cdr-$*,$(BUILD_DIR)/synth/cdr-$*)

# REED-SOLOMON DECODER
# The decoder alone at the product size and at the smallest, its units kept
# for the cell report and its data buffer on the register-file macros.
RSFEC_SYNTH_CONFIGS := p100 p8
RSFEC_SYNTH_PARAMS_p100 := P=100 CNT_W=48
RSFEC_SYNTH_PARAMS_p8 := P=8 CNT_W=48

synth-rsfec: $(addprefix synth-rsfec-,$(RSFEC_SYNTH_CONFIGS))

synth-rsfec-%: flow-check
	@mkdir -p $(BUILD_DIR)/synth/rsfec-$*
	$(call SYNTH_RSFEC,$(RSFEC_LIST),$(foreach p,$(RSFEC_SYNTH_PARAMS_$*),-G $(p)),$(BUILD_DIR)/synth/rsfec-$*)
	@$(call SYNTH_RESET_REPORT,synth-rsfec-$*,tme_rsfec,$(BUILD_DIR)/synth/rsfec-$*,syn/tme_rsfec.sdc,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS))
	@$(call SYNTH_CHECK,synth-rsfec-$*,$(BUILD_DIR)/synth/rsfec-$*)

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
