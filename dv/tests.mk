# TOP-LEVEL TESTS
# The simulator command comes from TME_SIM, TME_SIM_PARAM and TME_SIM_RANDOM_INIT,
# which tools/tools.mk exports.
TEST_BUILD ?= build/tests
TEST_JOBS ?= $(CORES)
TEST_RUNNER = python3 dv/scripts/run_tests.py --build $(TEST_BUILD) -j $(TEST_JOBS)
RECORD_CASES = short_pam4 clean_pam4 clean_nrz pmd_g05_d0 pmd_g05_d05 pmd_g05_d1 asym_pam4 asym_nrz pmd_g05_d075 pmd_g05_d1_b asym_pam4_long_a asym_pam4_long_b asym_pam4_long_c \
  asym_pam4_w18_a asym_pam4_w18_b asym_pam4_w18_c asym_pam4_w18_d
WAVEFORM_CASES = wf_clean_pam4 wf_g05_d0 wf_g05_d05 wf_cd_pam4 wf_nrz_d0

.PHONY: test test-long test-verilator records loop-model

# ONLY="name ..." runs the named tests instead of the suite.
test:
	$(TEST_RUNNER) $(if $(ONLY),$(addprefix --only ,$(ONLY)),--suite ci)

test-long:
	$(TEST_RUNNER) --suite long

# Records at the product's SPS and ADC_W. The runner makes the others it needs.
records:
	python3 dv/scripts/tme_channel.py --out $(TEST_BUILD)/records/sps1_adc8 \
	  $(addprefix --case ,$(RECORD_CASES) $(WAVEFORM_CASES))

# LOOP MODEL
# Detector gain on each waveform record, the linear jitter transfer at the reset
# gains, and the behavioural closed loop with LOOP_JITTER UI of jitter. Records
# already in the folder are used as they are.
LOOP_RECORDS = wf_g05_d0 wf_g05_d05 wf_cd_pam4 wf_nrz_d0
LOOP_FOLDER = $(TEST_BUILD)/records/sps1_adc8
LOOP_JITTER ?= 0.05

loop-model:
	@mkdir -p $(LOOP_FOLDER)
	@set -e; for record in $(LOOP_RECORDS); do \
	  [ -f $(LOOP_FOLDER)/$$record.wfm ] || python3 dv/scripts/tme_channel.py --out $(LOOP_FOLDER) --case $$record; \
	  python3 dv/scripts/tme_loop_model.py --record $(LOOP_FOLDER)/$$record.wfm --closed-loop $(LOOP_JITTER); \
	done

# VERILATOR BUILD
# The same testbench built once per configuration, for the tests marked verilator.
VERILATOR ?= verilator
VERILATOR_OPTIONS = --timing --assert --top-module tb_tme_edc -Wno-fatal -Wno-lint -Wno-style \
  --timescale 1ns/1ps --x-assign unique --x-initial unique --quiet-exit
VERILATOR_FLAGS = --binary $(VERILATOR_OPTIONS) -j 4 -CFLAGS -O1

# The model is compiled as C beforehand, because Verilator would compile it as C++.
# The runner fills in the top of each test's bench.
BENCH_TOP = --top-module {top}
test-verilator: export TME_BUILD = gcc -O2 -r -o {out}/tme_model.o {sources} && $(VERILATOR) $(subst --top-module tb_tme_edc,$(BENCH_TOP),$(VERILATOR_FLAGS)) -f {filelist} {out}/tme_model.o {params} --Mdir {out} -o {top}
test-verilator: export TME_RUN = {out}/{top} +verilator+seed+{seed} +verilator+error+limit+20 {plusargs} {extra}
test-verilator: export TME_RUN_RANDOM_INIT = +verilator+rand+reset+2
test-verilator: export TME_SIM_PARAM = -G{name}={value}

test-verilator:
	$(TEST_RUNNER) --mode build --suite all --filter verilator --build $(TEST_BUILD)/verilator

# COVERAGE
# Line, branch and cover-point counts over the tests marked coverage and the
# unit testbenches, each built once with coverage. Every run writes its own
# data file, and the report reads the merge of them all.
COVERAGE_BUILD ?= build/coverage
COVERAGE_JOBS ?= $(CORES)
VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_FLAGS = --main --exe $(VERILATOR_OPTIONS) \
  --coverage-line --coverage-user $(abspath $(COVERAGE_BUILD))/coverage.vlt
# Verilator only writes the C++, and a make of its own compiles it. Under make -j
# that make takes its jobs from the job server, and alone it takes every core.
# $(1) folder, $(2) top
COVERAGE_COMPILE = $(MAKE) --no-print-directory -C $(1) -f V$(2).mk \
  $(if $(findstring jobserver-auth,$(MAKEFLAGS)),,-j $(CORES)) $(COVERAGE_OPT)
# The coverage build is not optimized. In the MLSE configuration the register
# readback becomes one C++ function of about 190,000 lines, which took minutes
# to compile at -O1, while a coverage test runs for seconds.
COVERAGE_OPT ?= OPT_FAST=-O0 OPT_GLOBAL=-O0 OPT_SLOW=-O0
COVERAGE_DATA = $(abspath $(COVERAGE_BUILD))/data

# Coverage is turned off inside extend_field of the register unit. Its only
# condition compares the loop index with a constant width argument, and
# instrumented it unrolls into one C++ function of about 50 MB that was still
# compiling after ten minutes.
COVERAGE_OFF = awk '/function automatic .*extend_field/ {first = NR} \
  first && /endfunction/ {print "coverage_off -file \"*rtl/tme_csr_regs.sv\" -lines " first "-" NR; exit}' \
  rtl/tme_csr_regs.sv

.PHONY: coverage coverage-top coverage-units

# The top-level tests and the unit testbenches run side by side under make -j.
coverage:
	@rm -rf $(COVERAGE_BUILD); mkdir -p $(COVERAGE_DATA)
	@{ echo '`verilator_config'; $(COVERAGE_OFF); } > $(COVERAGE_BUILD)/coverage.vlt
	@grep -q coverage_off $(COVERAGE_BUILD)/coverage.vlt || { echo "coverage: extend_field not found"; exit 1; }
	@$(MAKE) --no-print-directory -k coverage-top coverage-units; runs=$$?; \
	[ $$runs -eq 0 ] || echo "coverage: a build or a run failed"; \
	$(VERILATOR_COVERAGE) --write $(COVERAGE_BUILD)/merged.dat $(COVERAGE_DATA)/*.dat && \
	$(VERILATOR_COVERAGE) --write-info $(COVERAGE_BUILD)/coverage.info $(COVERAGE_DATA)/*.dat && \
	python3 dv/scripts/coverage_report.py $(COVERAGE_BUILD)/coverage.info \
	  --data $(COVERAGE_BUILD)/merged.dat --missed $(COVERAGE_BUILD)/missed.txt; report=$$?; \
	[ $$runs -eq 0 ] && [ $$report -eq 0 ]

# The model is compiled as C beforehand, because Verilator would compile it as C++.
coverage-top: export TME_BUILD = gcc -O2 -r -o {out}/tme_model.o {sources} && $(VERILATOR) $(subst --top-module tb_tme_edc,$(BENCH_TOP),$(COVERAGE_FLAGS)) -f {filelist} {out}/tme_model.o {params} --Mdir {out} -o {top} && $(call COVERAGE_COMPILE,{out},{top})
coverage-top: export TME_RUN = {out}/{top} +verilator+seed+{seed} +verilator+error+limit+20 +verilator+coverage+file+$(COVERAGE_DATA)/{name}.dat {plusargs} {extra}
coverage-top: export TME_RUN_RANDOM_INIT = +verilator+rand+reset+2
coverage-top: export TME_SIM_PARAM = -G{name}={value}

# ONLY="name ..." builds and runs the named tests alone.
coverage-top:
	python3 dv/scripts/run_tests.py --build $(COVERAGE_BUILD) -j $(COVERAGE_JOBS) --mode build \
	  $(if $(ONLY),$(addprefix --only ,$(ONLY)),--suite all --filter coverage)

# UNIT TESTBENCHES WITH COVERAGE
COVERAGE_UNITS := tb_tme_mlse tb_tme_mon_snr tb_tme_dfe_prefix tb_tme_slicer_search tb_tme_rsfec_kes \
  tb_tme_rsfec_chien
COVERAGE_SOURCES_tb_tme_mlse := -f dv/tb/tb_tme_mlse.f
COVERAGE_SOURCES_tb_tme_mon_snr := rtl/tme_pkg.sv rtl/tme_slicer_sum_tree.sv rtl/tme_mon_snr.sv \
  dv/tb/tb_tme_mon_snr.sv dv/checkers/tme_edc_cover.sv
COVERAGE_SOURCES_tb_tme_dfe_prefix := rtl/tme_pkg.sv rtl/tme_dfe_prefix.sv dv/tb/tb_tme_dfe_prefix.sv
COVERAGE_SOURCES_tb_tme_slicer_search := rtl/tme_pkg.sv rtl/tme_slicer_search.sv \
  dv/tb/tb_tme_slicer_search.sv
COVERAGE_SOURCES_tb_tme_rsfec_kes = $(RSFEC_UNIT_SOURCES_tb_tme_rsfec_kes)
COVERAGE_SOURCES_tb_tme_rsfec_chien = $(RSFEC_UNIT_SOURCES_tb_tme_rsfec_chien)

coverage-units: $(addprefix coverage-unit-,$(COVERAGE_UNITS))

coverage-unit-%:
	@$(VERILATOR) $(subst --top-module tb_tme_edc,--top-module $*,$(COVERAGE_FLAGS)) \
	  $(COVERAGE_SOURCES_$*) --Mdir $(COVERAGE_BUILD)/$* -o $* > $(COVERAGE_BUILD)/$*.log 2>&1 && \
	$(call COVERAGE_COMPILE,$(COVERAGE_BUILD)/$*,$*) >> $(COVERAGE_BUILD)/$*.log 2>&1 && \
	$(COVERAGE_BUILD)/$*/$* +verilator+seed+1 +verilator+coverage+file+$(COVERAGE_DATA)/$*.dat \
	  >> $(COVERAGE_BUILD)/$*.log 2>&1; status=$$?; \
	grep -h "passed\|failed" $(COVERAGE_BUILD)/$*.log | tail -1; \
	[ $$status -eq 0 ] || { echo "coverage: $* failed (see $(COVERAGE_BUILD)/$*.log)"; exit 1; }

# CLOSED-LOOP LANE
# The long lane runs: the acquisition grid in both builds, 2^20 symbols of
# tracking, the whole jitter-transfer sweep and the jitter mask.
.PHONY: test-lane-long

test-lane-long:
	$(TEST_RUNNER) --suite lane-long
