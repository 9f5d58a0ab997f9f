# TOP-LEVEL TESTS
# The simulator command comes from TME_SIM, TME_SIM_PARAM and TME_SIM_RANDOM_INIT,
# which tools/tools.mk exports.
TEST_BUILD ?= build/tests
TEST_JOBS ?= 8
TEST_RUNNER = python3 dv/scripts/run_tests.py --build $(TEST_BUILD) -j $(TEST_JOBS)
RECORD_CASES = short_pam4 clean_pam4 clean_nrz pmd_g05_d0 pmd_g05_d05 pmd_g05_d1 asym_pam4 asym_nrz pmd_g05_d075 pmd_g05_d1_b asym_pam4_long_a asym_pam4_long_b asym_pam4_long_c

.PHONY: test test-long test-verilator records

# ONLY="name ..." runs the named tests instead of the suite.
test:
	$(TEST_RUNNER) $(if $(ONLY),$(addprefix --only ,$(ONLY)),--suite ci)

test-long:
	$(TEST_RUNNER) --suite long

# Records at the product's SPS and ADC_W. The runner makes the others it needs.
records:
	python3 dv/scripts/tme_channel.py --out $(TEST_BUILD)/records/sps1_adc8 \
	  $(addprefix --case ,$(RECORD_CASES))

# VERILATOR BUILD
# The same testbench built once per configuration, for the tests marked verilator.
VERILATOR ?= verilator
VERILATOR_FLAGS = --binary --timing --assert --top-module tb_tme_edc -Wno-fatal -Wno-lint \
  -Wno-style --timescale 1ns/1ps --x-assign unique --x-initial unique -j 4 \
  -CFLAGS -O1 --quiet-exit

# The model is compiled as C beforehand, because Verilator would compile it as C++.
test-verilator: export TME_BUILD = gcc -O2 -r -o {out}/tme_model.o {sources} && $(VERILATOR) $(VERILATOR_FLAGS) -f {filelist} {out}/tme_model.o {params} --Mdir {out} -o tb_tme_edc
test-verilator: export TME_RUN = {out}/tb_tme_edc +verilator+seed+{seed} +verilator+error+limit+20 {plusargs} {extra}
test-verilator: export TME_RUN_RANDOM_INIT = +verilator+rand+reset+2
test-verilator: export TME_SIM_PARAM = -G{name}={value}

test-verilator:
	$(TEST_RUNNER) --mode build --suite all --filter verilator --build $(TEST_BUILD)/verilator
