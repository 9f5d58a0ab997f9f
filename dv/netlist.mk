# NETLIST SIMULATION
# make gls takes each build at P = 8 and 31 taps through synthesis (when its
# netlist is missing or older than the RTL), two top-level tests on the netlist
# and on the RTL, and the reset-from-X testbench on both. The clock-recovery
# block at P = 8 goes through the same steps with its own bench, and a lane test
# then runs the DFE and clock-recovery netlists together. The decoder at P = 8
# has its own bench and reset testbench too. It is not part of ci.
# The simulator and synthesis commands come from tools/tools.mk.
GLS_BUILD ?= $(BUILD_DIR)/gls
GLS_CONFIGS := p8 mlse-p8
GLS_SYNTH_THREADS ?= 2
GLS_TESTS_p8 := gls_smoke_p8 gls_reconfig_p8
GLS_TESTS_mlse-p8 := gls_mlse_table_p8 gls_mlse_reconfig_p8
GLS_TB_LIST := dv/tb/tb_netlist.f
GLS_SHELL := rtl/tme_pkg.sv dv/tb/tme_regfile_models.sv dv/tb/tme_edc_netlist_shell.sv
GLS_RESET_TB := dv/tb/tme_tb_regs_pkg.sv dv/tb/tb_tme_reset_x.sv
GLS_MODEL := dv/model/tme_model.c dv/model/tme_wiener.c

# Reset lengths of the reset-from-X runs, in cycles. The specification sets no
# minimum, so one cycle is the case that counts. A length listed as known is
# reported as KNOWN when irq is its only unknown output; none is listed now.
GLS_RESET_CYCLES := 1 2
GLS_KNOWN_RESET_CYCLES :=

.PHONY: gls
.PRECIOUS: $(GLS_BUILD)/%/tme_edc_netlist.v

gls: flow-check
	@status=0; for config in $(GLS_CONFIGS) $(GLS_CDR_CONFIGS) $(GLS_LANE_CONFIGS) $(GLS_RSFEC_CONFIGS); do \
	  rm -f $(GLS_BUILD)/$$config/summary.txt; \
	  $(MAKE) --no-print-directory gls-$$config || status=1; \
	done; \
	echo; for config in $(GLS_CONFIGS) $(GLS_CDR_CONFIGS) $(GLS_LANE_CONFIGS) $(GLS_RSFEC_CONFIGS); do \
	  cat $(GLS_BUILD)/$$config/summary.txt 2>/dev/null || echo "gls $$config: FAIL, no summary"; \
	done; \
	exit $$status

# SYNTHESIS WHEN NEEDED
$(BUILD_DIR)/synth/p8/tme_edc.v: $(addprefix rtl/,$(shell cat $(DFE_LIST))) $(DFE_LIST) syn/tme_edc.sdc
$(BUILD_DIR)/synth/mlse-p8/tme_edc.v: $(addprefix rtl/,$(shell cat $(MLSE_LIST))) $(MLSE_LIST) syn/tme_edc.sdc

$(BUILD_DIR)/synth/%/tme_edc.v:
	@mkdir -p $(GLS_BUILD)/$*
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory synth-$* SYNTH_THREADS=$(GLS_SYNTH_THREADS) || { rm -f $@; exit 1; }; \
	echo "synthesis $$(( $$(date +%s) - start ))" > $(GLS_BUILD)/$*/synth_time.txt

# The netlist's top is renamed so that the shell can take the RTL's name.
$(GLS_BUILD)/%/tme_edc_netlist.v: $(BUILD_DIR)/synth/%/tme_edc.v
	@mkdir -p $(@D)
	@sed -E 's/^module tme_edc([ (])/module tme_edc_netlist\1/' $< > $@.part
	@[ "$$(grep -c '^module tme_edc_netlist[ (]' $@.part)" = 1 ] || \
	  { echo "gls $*: the top module was not found in $<"; rm -f $@.part; exit 1; }
	@mv $@.part $@

# STEPS OF ONE BUILD
# Each step appends "name verdict seconds" to steps.txt, and its output goes to
# a log of the same name. A step that cannot run is a FAIL.
GLS_PARAMS = $(call SIM_PARAMS,$(SYNTH_PARAMS_$*))
GLS_NETLIST = $(call NETLIST_DEFINES,$(SYNTH_PARAMS_$*)) $(GLS_BUILD)/$*/tme_edc_netlist.v

# $(1) step name, $(2) command, $(3) verdict test on $$log and $$status
define GLS_STEP
log=$(GLS_BUILD)/$*/$(1).log; start=$$(date +%s); \
{ $(2); } > $$log 2>&1; status=$$?; \
seconds=$$(( $$(date +%s) - start )); \
if $(3); then verdict=PASS; else verdict=FAIL; fi; \
echo "$(1) $$verdict $$seconds" >> $(GLS_BUILD)/$*/steps.txt
endef

GLS_PASSED = [ $$status -eq 0 ]
GLS_TEST_PASSED = [ $$status -eq 0 ] && grep -q "^$(words $(GLS_TESTS_$*)) passed, 0 failed$$" $$log
GLS_RESET_PASSED = [ $$status -eq 0 ] && grep -qx "reset_x: PASS" $$log

gls-%: $(GLS_BUILD)/%/tme_edc_netlist.v
	@rm -f $(GLS_BUILD)/$*/steps.txt $(GLS_BUILD)/$*/summary.txt
	@echo "gls $*: compiling the top-level testbench on the netlist"
	@$(call GLS_STEP,netlist_compile,$(call NETLIST_COMPILE,tb_tme_edc,-f $(GLS_TB_LIST) $(GLS_MODEL) \
	  $(GLS_NETLIST) $(GLS_PARAMS),$(GLS_BUILD)/$*/netlist_compile.status),$(GLS_PASSED))
	@echo "gls $*: $(GLS_TESTS_$*) on the netlist"
	@$(call GLS_STEP,netlist_test,TME_SIM='$(call NETLIST_TEST_SIM,$(GLS_NETLIST))' \
	  python3 dv/scripts/run_tests.py --build $(abspath $(GLS_BUILD))/$*/netlist_test \
	  --filelist $(GLS_TB_LIST) $(addprefix --only ,$(GLS_TESTS_$*)) -j 1,$(GLS_TEST_PASSED))
	@echo "gls $*: $(GLS_TESTS_$*) on the RTL"
	@$(call GLS_STEP,rtl_test,TME_SIM='$(TME_SIM) $(SIM_THREADS)' \
	  python3 dv/scripts/run_tests.py --build $(abspath $(GLS_BUILD))/$*/rtl_test \
	  $(addprefix --only ,$(GLS_TESTS_$*)) -j 1,$(GLS_TEST_PASSED))
	@echo "gls $*: compiling the reset-from-X testbench on the netlist"
	@$(call GLS_STEP,netlist_reset_compile,$(call NETLIST_COMPILE,tb_tme_reset_x,$(GLS_SHELL) \
	  $(GLS_RESET_TB) $(GLS_NETLIST) $(GLS_PARAMS),$(GLS_BUILD)/$*/netlist_reset_compile.status),$(GLS_PASSED))
	@for cycles in $(GLS_RESET_CYCLES); do \
	  echo "gls $*: reset from X, $$cycles cycle(s), on the netlist and on the RTL"; \
	  $(call GLS_STEP,netlist_reset_$$cycles,$(call NETLIST_SIM,tb_tme_reset_x,$(GLS_SHELL) $(GLS_RESET_TB) \
	    $(GLS_NETLIST) $(GLS_PARAMS) +reset_cycles=$$cycles),$(GLS_RESET_PASSED)); \
	  $(call GLS_STEP,rtl_reset_$$cycles,$(call RTL_SIM,tb_tme_reset_x,-F $(SYNTH_LIST_$*) $(GLS_RESET_TB) \
	    $(GLS_PARAMS) +reset_cycles=$$cycles),$(GLS_RESET_PASSED)); \
	done
	@GLS_BUILD=$(GLS_BUILD)/$* GLS_CONFIG=$* GLS_TESTS="$(GLS_TESTS_$*)" GLS_RESET_CYCLES="$(GLS_RESET_CYCLES)" \
	  GLS_KNOWN_RESET_CYCLES="$(GLS_KNOWN_RESET_CYCLES)" \
	  GLS_SYNTH_SUMMARY="$$($(call SYNTH_SUMMARY,$(BUILD_DIR)/synth/$*))" \
	  python3 dv/scripts/gls_summary.py

# CLOCK RECOVERY
# The block's netlist stands alone, so its bench, shell and reset testbench are
# its own. Synthesis is that of make synth-cdr-p8.
GLS_CDR_CONFIGS := cdr-p8
GLS_CDR_TESTS_cdr-p8 := gls_cdr_smoke_p8 gls_cdr_p8
GLS_CDR_TB_LIST := dv/tb/tb_cdr_netlist.f
GLS_CDR_SHELL := dv/tb/tme_cdr_netlist_shell.sv
GLS_CDR_RESET_TB := dv/tb/tb_tme_cdr_reset_x.sv
GLS_CDR_MODEL := dv/model/tme_cdr_model.c

.PRECIOUS: $(GLS_BUILD)/cdr-%/tme_cdr_netlist.v

$(BUILD_DIR)/synth/cdr-p8/tme_cdr.v: $(addprefix rtl/,$(shell cat $(CDR_LIST))) $(CDR_LIST) syn/tme_cdr.sdc

$(BUILD_DIR)/synth/cdr-%/tme_cdr.v:
	@mkdir -p $(GLS_BUILD)/cdr-$*
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory synth-cdr-$* SYNTH_THREADS=$(GLS_SYNTH_THREADS) || { rm -f $@; exit 1; }; \
	echo "synthesis $$(( $$(date +%s) - start ))" > $(GLS_BUILD)/cdr-$*/synth_time.txt

$(GLS_BUILD)/cdr-%/tme_cdr_netlist.v: $(BUILD_DIR)/synth/cdr-%/tme_cdr.v
	@mkdir -p $(@D)
	@sed -E 's/^module tme_cdr([ (])/module tme_cdr_netlist\1/' $< > $@.part
	@[ "$$(grep -c '^module tme_cdr_netlist[ (]' $@.part)" = 1 ] || \
	  { echo "gls cdr-$*: the top module was not found in $<"; rm -f $@.part; exit 1; }
	@mv $@.part $@

GLS_CDR_SIZE = $(CDR_SYNTH_PARAMS_$(patsubst cdr-%,%,$*))
GLS_CDR_PARAMS = $(call SIM_PARAMS,$(GLS_CDR_SIZE))
GLS_CDR_NETLIST = $(call NETLIST_DEFINES,$(GLS_CDR_SIZE)) $(GLS_BUILD)/$*/tme_cdr_netlist.v
GLS_CDR_TEST_PASSED = [ $$status -eq 0 ] && grep -q "^$(words $(GLS_CDR_TESTS_$*)) passed, 0 failed$$" $$log
GLS_CDR_RESET_PASSED = [ $$status -eq 0 ] && grep -qx "cdr_reset_x: PASS" $$log

# A static pattern, so that the stem is the whole configuration name
$(addprefix gls-,$(GLS_CDR_CONFIGS)): gls-%: $(GLS_BUILD)/%/tme_cdr_netlist.v
	@rm -f $(GLS_BUILD)/$*/steps.txt $(GLS_BUILD)/$*/summary.txt
	@echo "gls $*: compiling the clock-recovery bench on the netlist"
	@$(call GLS_STEP,netlist_compile,$(call NETLIST_COMPILE,tb_tme_cdr,-f $(GLS_CDR_TB_LIST) $(GLS_CDR_MODEL) \
	  $(GLS_CDR_NETLIST) $(GLS_CDR_PARAMS),$(GLS_BUILD)/$*/netlist_compile.status),$(GLS_PASSED))
	@echo "gls $*: $(GLS_CDR_TESTS_$*) on the netlist"
	@$(call GLS_STEP,netlist_test,TME_SIM='$(call NETLIST_TEST_SIM,$(GLS_CDR_NETLIST))' \
	  python3 dv/scripts/run_tests.py --build $(abspath $(GLS_BUILD))/$*/netlist_test \
	  --filelist $(GLS_CDR_TB_LIST) $(addprefix --only ,$(GLS_CDR_TESTS_$*)) -j 1,$(GLS_CDR_TEST_PASSED))
	@echo "gls $*: $(GLS_CDR_TESTS_$*) on the RTL"
	@$(call GLS_STEP,rtl_test,TME_SIM='$(TME_SIM) $(SIM_THREADS)' \
	  python3 dv/scripts/run_tests.py --build $(abspath $(GLS_BUILD))/$*/rtl_test \
	  $(addprefix --only ,$(GLS_CDR_TESTS_$*)) -j 1,$(GLS_CDR_TEST_PASSED))
	@echo "gls $*: compiling the reset-from-X testbench on the netlist"
	@$(call GLS_STEP,netlist_reset_compile,$(call NETLIST_COMPILE,tb_tme_cdr_reset_x,$(GLS_CDR_SHELL) \
	  $(GLS_CDR_RESET_TB) $(GLS_CDR_NETLIST) $(GLS_CDR_PARAMS),$(GLS_BUILD)/$*/netlist_reset_compile.status),$(GLS_PASSED))
	@for cycles in $(GLS_RESET_CYCLES); do \
	  echo "gls $*: reset from X, $$cycles cycle(s), on the netlist and on the RTL"; \
	  $(call GLS_STEP,netlist_reset_$$cycles,$(call NETLIST_SIM,tb_tme_cdr_reset_x,$(GLS_CDR_SHELL) \
	    $(GLS_CDR_RESET_TB) $(GLS_CDR_NETLIST) $(GLS_CDR_PARAMS) +reset_cycles=$$cycles),$(GLS_CDR_RESET_PASSED)); \
	  $(call GLS_STEP,rtl_reset_$$cycles,$(call RTL_SIM,tb_tme_cdr_reset_x,-F $(CDR_LIST) $(GLS_CDR_RESET_TB) \
	    $(GLS_CDR_PARAMS) +reset_cycles=$$cycles),$(GLS_CDR_RESET_PASSED)); \
	done
	@GLS_BUILD=$(GLS_BUILD)/$* GLS_CONFIG=$* GLS_TESTS="$(GLS_CDR_TESTS_$*)" GLS_RESET_CYCLES="$(GLS_RESET_CYCLES)" \
	  GLS_RESET_NAME=cdr_reset_x GLS_SYNTH_SUMMARY="$$($(call SYNTH_SUMMARY,$(BUILD_DIR)/synth/$*))" \
	  python3 dv/scripts/gls_summary.py

# CLOSED LANE
# The DFE netlist and the clock-recovery netlist at P = 8 in the lane bench. The
# two shells share the TME_NETLIST_* macros, which have the same values here.
GLS_LANE_CONFIGS := lane-p8
GLS_LANE_TESTS_lane-p8 := gls_lane_track_p8
GLS_LANE_TB_LIST := dv/tb/tb_lane_netlist.f
GLS_LANE_MODEL := dv/model/tme_model.c dv/model/tme_wiener.c dv/model/tme_pi_adc.c dv/model/tme_cdr_model.c
GLS_LANE_NETLIST = $(call NETLIST_DEFINES,$(SYNTH_PARAMS_p8)) $(GLS_BUILD)/p8/tme_edc_netlist.v \
  $(GLS_BUILD)/cdr-p8/tme_cdr_netlist.v
# A lane run counts when it ends with no mismatch against either model. Its
# loop limits are judged by the RTL run, and the netlist run must print the
# same lane figures.
GLS_LANE_MATCHED = [ $$status -eq 0 ] && grep -Eq "lane_track: (PASS$$|FAIL, 0 equalizer mismatches, 0 clock-recovery mismatches, )" \
  $(GLS_BUILD)/$*/$(1)/logs/gls_lane_track_p8.log
# The bench opens its record at time zero, so the compile takes the one that
# the RTL run made.
GLS_LANE_RECORD = $(GLS_BUILD)/$*/rtl_test/records/sps1_adc8/wf_g05_d0.wfm
GLS_LANE_FIGURES = grep "^lane_track: " $(GLS_BUILD)/$*/$(1)/logs/gls_lane_track_p8.log | sed 's/record [^,]*,/record,/'

gls-lane-p8: $(GLS_BUILD)/p8/tme_edc_netlist.v $(GLS_BUILD)/cdr-p8/tme_cdr_netlist.v

$(addprefix gls-,$(GLS_LANE_CONFIGS)): gls-%:
	@rm -f $(GLS_BUILD)/$*/steps.txt $(GLS_BUILD)/$*/summary.txt
	@mkdir -p $(GLS_BUILD)/$*
	@echo "gls $*: $(GLS_LANE_TESTS_$*) on the RTL"
	@$(call GLS_STEP,rtl_test,TME_SIM='$(TME_SIM) $(SIM_THREADS)' \
	  python3 dv/scripts/run_tests.py --build $(abspath $(GLS_BUILD))/$*/rtl_test \
	  $(addprefix --only ,$(GLS_LANE_TESTS_$*)) -j 1,$(call GLS_LANE_MATCHED,rtl_test))
	@echo "gls $*: compiling the lane bench on both netlists"
	@$(call GLS_STEP,netlist_compile,$(call NETLIST_COMPILE,tb_tme_lane,-f $(GLS_LANE_TB_LIST) $(GLS_LANE_MODEL) \
	  $(GLS_LANE_NETLIST) $(call SIM_PARAMS,$(SYNTH_PARAMS_p8)) +waveform=$(GLS_LANE_RECORD),$(GLS_BUILD)/$*/netlist_compile.status),$(GLS_PASSED))
	@echo "gls $*: $(GLS_LANE_TESTS_$*) on both netlists"
	@$(call GLS_STEP,netlist_test,TME_SIM='$(call NETLIST_TEST_SIM,$(GLS_LANE_NETLIST))' \
	  python3 dv/scripts/run_tests.py --build $(abspath $(GLS_BUILD))/$*/netlist_test \
	  --filelist $(GLS_LANE_TB_LIST) $(addprefix --only ,$(GLS_LANE_TESTS_$*)) -j 1,$(call GLS_LANE_MATCHED,netlist_test))
	@$(call GLS_LANE_FIGURES,netlist_test) > $(GLS_BUILD)/$*/netlist_figures.txt; \
	$(call GLS_LANE_FIGURES,rtl_test) > $(GLS_BUILD)/$*/rtl_figures.txt; \
	$(call GLS_STEP,same_figures,diff $(GLS_BUILD)/$*/netlist_figures.txt $(GLS_BUILD)/$*/rtl_figures.txt \
	  && [ -s $(GLS_BUILD)/$*/rtl_figures.txt ],$(GLS_PASSED))
	@GLS_BUILD=$(GLS_BUILD)/$* GLS_CONFIG=$* GLS_TESTS="$(GLS_LANE_TESTS_$*)" GLS_RESET_CYCLES= \
	  GLS_EXTRA_STEPS="same_figures:lane figures as on the RTL" \
	  GLS_NETLISTS="those of gls p8 and gls cdr-p8" python3 dv/scripts/gls_summary.py

# REED-SOLOMON DECODER
# The decoder's netlist stands alone, with its own bench, shell and reset
# testbench. Synthesis is that of make synth-rsfec-p8, with the data buffer on
# the register-file macros and the testbench's models of them.
GLS_RSFEC_CONFIGS := rsfec-p8
GLS_RSFEC_TESTS_rsfec-p8 := gls_rsfec_p8
GLS_RSFEC_TB_LIST := dv/tb/tb_rsfec_netlist.f
GLS_RSFEC_SHELL := rtl/tme_gf_pkg.sv rtl/tme_rsfec_pkg.sv dv/tb/tme_regfile_models.sv \
  dv/tb/tme_rsfec_netlist_shell.sv
GLS_RSFEC_RESET_TB := dv/tb/tb_tme_rsfec_reset_x.sv
GLS_RSFEC_MODEL := dv/model/tme_rsfec_model.c dv/model/tme_rsfec_check.c

.PRECIOUS: $(GLS_BUILD)/rsfec-%/tme_rsfec_netlist.v

$(BUILD_DIR)/synth/rsfec-p8/tme_rsfec.v: $(addprefix rtl/,$(shell cat $(RSFEC_LIST))) $(RSFEC_LIST) syn/tme_rsfec.sdc

$(BUILD_DIR)/synth/rsfec-%/tme_rsfec.v:
	@mkdir -p $(GLS_BUILD)/rsfec-$*
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory synth-rsfec-$* SYNTH_THREADS=$(GLS_SYNTH_THREADS) || { rm -f $@; exit 1; }; \
	echo "synthesis $$(( $$(date +%s) - start ))" > $(GLS_BUILD)/rsfec-$*/synth_time.txt

$(GLS_BUILD)/rsfec-%/tme_rsfec_netlist.v: $(BUILD_DIR)/synth/rsfec-%/tme_rsfec.v
	@mkdir -p $(@D)
	@sed -E 's/^module tme_rsfec([ (])/module tme_rsfec_netlist\1/' $< > $@.part
	@[ "$$(grep -c '^module tme_rsfec_netlist[ (]' $@.part)" = 1 ] || \
	  { echo "gls rsfec-$*: the top module was not found in $<"; rm -f $@.part; exit 1; }
	@mv $@.part $@

GLS_RSFEC_SIZE = $(RSFEC_SYNTH_PARAMS_$(patsubst rsfec-%,%,$*))
GLS_RSFEC_PARAMS = $(call SIM_PARAMS,$(GLS_RSFEC_SIZE))
GLS_RSFEC_NETLIST = $(call NETLIST_DEFINES,$(GLS_RSFEC_SIZE)) $(GLS_BUILD)/$*/tme_rsfec_netlist.v
GLS_RSFEC_TEST_PASSED = [ $$status -eq 0 ] && grep -q "^$(words $(GLS_RSFEC_TESTS_$*)) passed, 0 failed$$" $$log
GLS_RSFEC_RESET_PASSED = [ $$status -eq 0 ] && grep -qx "rsfec_reset_x: PASS" $$log

# The reset testbench plays the stream of the netlist test in a loop, and the
# compile step takes it too, because the bench opens its stream at time zero.
GLS_RSFEC_STREAM_CASE := mix_short
GLS_RSFEC_STREAM = $(GLS_BUILD)/$*/streams/$(GLS_RSFEC_STREAM_CASE).str
GLS_RSFEC_STREAM_ARGS = +test=rsfec_stream +stream=$(GLS_RSFEC_STREAM)

$(addprefix gls-,$(GLS_RSFEC_CONFIGS)): gls-%: $(GLS_BUILD)/%/tme_rsfec_netlist.v
	@rm -f $(GLS_BUILD)/$*/steps.txt $(GLS_BUILD)/$*/summary.txt
	@echo "gls $*: stream $(GLS_RSFEC_STREAM_CASE)"
	@$(call GLS_STEP,stream,python3 dv/scripts/tme_rsfec_stream.py --out $(GLS_BUILD)/$*/streams \
	  --case $(GLS_RSFEC_STREAM_CASE) --p $(word 2,$(subst =, ,$(filter P=%,$(GLS_RSFEC_SIZE)))) \
	  && [ -s $(GLS_RSFEC_STREAM) ],$(GLS_PASSED))
	@echo "gls $*: compiling the decoder bench on the netlist"
	@$(call GLS_STEP,netlist_compile,$(call NETLIST_COMPILE,tb_tme_rsfec,-f $(GLS_RSFEC_TB_LIST) $(GLS_RSFEC_MODEL) \
	  $(GLS_RSFEC_NETLIST) $(GLS_RSFEC_PARAMS) $(GLS_RSFEC_STREAM_ARGS),$(GLS_BUILD)/$*/netlist_compile.status),$(GLS_PASSED))
	@echo "gls $*: $(GLS_RSFEC_TESTS_$*) on the netlist"
	@$(call GLS_STEP,netlist_test,TME_SIM='$(call NETLIST_TEST_SIM,$(GLS_RSFEC_NETLIST))' \
	  python3 dv/scripts/run_tests.py --build $(abspath $(GLS_BUILD))/$*/netlist_test \
	  --filelist $(GLS_RSFEC_TB_LIST) $(addprefix --only ,$(GLS_RSFEC_TESTS_$*)) -j 1,$(GLS_RSFEC_TEST_PASSED))
	@echo "gls $*: $(GLS_RSFEC_TESTS_$*) on the RTL"
	@$(call GLS_STEP,rtl_test,TME_SIM='$(TME_SIM) $(SIM_THREADS)' \
	  python3 dv/scripts/run_tests.py --build $(abspath $(GLS_BUILD))/$*/rtl_test \
	  $(addprefix --only ,$(GLS_RSFEC_TESTS_$*)) -j 1,$(GLS_RSFEC_TEST_PASSED))
	@echo "gls $*: compiling the reset-from-X testbench on the netlist"
	@$(call GLS_STEP,netlist_reset_compile,$(call NETLIST_COMPILE,tb_tme_rsfec_reset_x,$(GLS_RSFEC_SHELL) \
	  $(GLS_RSFEC_RESET_TB) $(GLS_RSFEC_NETLIST) $(GLS_RSFEC_PARAMS) +stream=$(GLS_RSFEC_STREAM),$(GLS_BUILD)/$*/netlist_reset_compile.status),$(GLS_PASSED))
	@for cycles in $(GLS_RESET_CYCLES); do \
	  echo "gls $*: reset from X, $$cycles cycle(s), on the netlist and on the RTL"; \
	  $(call GLS_STEP,netlist_reset_$$cycles,$(call NETLIST_SIM,tb_tme_rsfec_reset_x,$(GLS_RSFEC_SHELL) \
	    $(GLS_RSFEC_RESET_TB) $(GLS_RSFEC_NETLIST) $(GLS_RSFEC_PARAMS) +stream=$(GLS_RSFEC_STREAM) \
	    +reset_cycles=$$cycles),$(GLS_RSFEC_RESET_PASSED)); \
	  $(call GLS_STEP,rtl_reset_$$cycles,$(call RTL_SIM,tb_tme_rsfec_reset_x,-F $(RSFEC_LIST) $(GLS_RSFEC_RESET_TB) \
	    $(GLS_RSFEC_PARAMS) +stream=$(GLS_RSFEC_STREAM) +reset_cycles=$$cycles),$(GLS_RSFEC_RESET_PASSED)); \
	done
	@GLS_BUILD=$(GLS_BUILD)/$* GLS_CONFIG=$* GLS_TESTS="$(GLS_RSFEC_TESTS_$*)" GLS_RESET_CYCLES="$(GLS_RESET_CYCLES)" \
	  GLS_RESET_NAME=rsfec_reset_x GLS_EXTRA_STEPS="stream:stream file" \
	  GLS_SYNTH_SUMMARY="$$($(call SYNTH_SUMMARY,$(BUILD_DIR)/synth/$*))" \
	  python3 dv/scripts/gls_summary.py
