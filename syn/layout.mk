# LAYOUT
# Each unit is laid out alone through its flat shell in syn/pnr, at P = 8 and
# 31 taps. A unit that would pass 40,000 cells there is laid out with its own
# size parameters reduced.
PNR_DIR := $(BUILD_DIR)/pnr
PNR_UNITS := tme_dfe tme_ingress tme_mon_csr tme_ffe tme_adapt tme_slicer tme_mlse tme_cdr

# The FFE and adaptation drop to 15 taps, and adaptation to two gradient
# positions, to stay under 40,000 cells. The slicer's histogram bins depend on
# none of its parameters, so it stays near 139,000 cells even with 6-bit
# samples. The MLSE detector is smallest with one 8-symbol block per word, one
# symbol of acquisition and of traceback, and 6-bit samples.
PNR_PARAMS_tme_ingress := P=8 ADC_W=8 SPS=1
PNR_PARAMS_tme_dfe := P=8 ADC_W=8
PNR_PARAMS_tme_mon_csr := P=8 NTAPS=31 ADC_W=8 COEF_W=12 SPS=1 MAX_POS=8
PNR_PARAMS_tme_ffe := P=8 NTAPS=15 ADC_W=8 COEF_W=12 SPS=1
PNR_PARAMS_tme_adapt := P=8 NTAPS=15 ADC_W=8 COEF_W=12 SPS=1 MAX_POS=2
PNR_PARAMS_tme_slicer := P=8 ADC_W=6
PNR_PARAMS_tme_mlse := P=8 ADC_W=6 MLSE_BLOCK=8 MLSE_ACQ=1 MLSE_TB=1
PNR_PARAMS_tme_cdr := P=8 SPS=1 ADC_W=8

# The clock-recovery block has flat ports, so it is laid out whole from its own
# file list with no shell.
PNR_TOP_tme_cdr := tme_cdr
PNR_SOURCES_tme_cdr := -F $(CDR_LIST)

# The ingress has 2,165 ports and few cells, so its core is made larger to give
# the pins room along its edges.
PNR_FLOW_VARS_tme_ingress := CORE_UTILIZATION=14

# REED-SOLOMON DECODER
# The decoder is past 40,000 cells at P = 8, so its units are laid out one by
# one through their shells. The key-equation solver and the Chien search have
# no size parameter and stay past 40,000 cells alone, and are laid out at their
# one size. The data buffer of the correction unit is on register-file macros.
RSFEC_PNR_UNITS := tme_rsfec_kes tme_rsfec_chien tme_rsfec_syndrome tme_rsfec_align \
  tme_rsfec_mon tme_rsfec_correct tme_rsfec_csr tme_rsfec_lock
PNR_UNITS += $(RSFEC_PNR_UNITS)

PNR_PARAMS_tme_rsfec_align := P=8
PNR_PARAMS_tme_rsfec_correct := P=8
PNR_PARAMS_tme_rsfec_mon := CNT_W=48
PNR_PARAMS_tme_rsfec_csr := P=8 CNT_W=48

# The register shell has 1,280 ports on 1,700 cells, and the pins need a die
# perimeter of 123 um, so its core is made larger.
PNR_FLOW_VARS_tme_rsfec_csr := CORE_UTILIZATION=20

$(foreach unit,$(RSFEC_PNR_UNITS),$(eval PNR_SOURCES_$(unit) = -F $$(RSFEC_LIST) syn/pnr/$(unit)_layout.sv))

pnr_args = $(foreach p,$(PNR_PARAMS_$(1)),-G $(p))

.PHONY: pnr pnr-synth pnr-equiv pnr-report

# Every equivalence check runs and the report prints all units before pnr
# fails on any of them.
pnr: $(addprefix pnr-,$(PNR_UNITS))
	@status=0; \
	$(MAKE) --no-print-directory -k pnr-equiv || status=1; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	exit $$status

pnr-synth: $(addprefix pnr-synth-,$(PNR_UNITS))

pnr-equiv: $(addprefix pnr-equiv-,$(PNR_UNITS))

# SYNTHESIS OF ONE UNIT
pnr-synth-%: flow-check
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*
	@echo "pnr-synth $*: $(PNR_PARAMS_$*)"
	@start=$$(date +%s); \
	$(call PNR_SYNTH,$*,$(call pnr_args,$*),$(PNR_DIR)/$*) || { tail -20 $(PNR_DIR)/$*/synth.log; exit 1; }; \
	echo $$(( $$(date +%s) - start )) > $(PNR_DIR)/$*/synth.seconds

# PLACE AND ROUTE OF ONE UNIT
pnr-tme_%: pnr-synth-tme_%
	@echo "pnr tme_$*: place and route"
	@start=$$(date +%s); \
	$(call PNR_FLOW,tme_$*,$(PNR_DIR)/tme_$*,finish,$(PNR_FLOW_VARS_tme_$*)) || { tail -30 $(PNR_DIR)/tme_$*/flow.log; exit 1; }; \
	echo $$(( $$(date +%s) - start )) > $(PNR_DIR)/tme_$*/flow.seconds

# EQUIVALENCE OF ONE ROUTED UNIT
# The status file holds the checker's exit code, and only 0 passes.
pnr-equiv-%:
	@echo "pnr-equiv $*"
	@start=$$(date +%s); \
	($(call PNR_EQUIV,$*,$(call pnr_args,$*),$(PNR_DIR)/$*)); status=$$?; \
	echo $$status > $(PNR_DIR)/$*/equiv.status; \
	echo $$(( $$(date +%s) - start )) > $(PNR_DIR)/$*/equiv.seconds; \
	echo "pnr-equiv $*: exit $$status"; \
	[ $$status -eq 0 ]

pnr-report:
	python3 syn/pnr/layout_report.py $(PNR_DIR) $(PNR_UNITS)

# The decoder's units alone, with their checks and their rows of the report
.PHONY: pnr-rsfec
pnr-rsfec: $(addprefix pnr-,$(RSFEC_PNR_UNITS))
	@status=0; \
	$(MAKE) --no-print-directory -k $(addprefix pnr-equiv-,$(RSFEC_PNR_UNITS)) || status=1; \
	python3 syn/pnr/layout_report.py $(PNR_DIR) $(RSFEC_PNR_UNITS) || status=1; \
	exit $$status

# MACRO CHECK
# At its layout size no unit holds an array over 4,096 bits. This second
# layout of the MLSE detector has a window of 27 symbols, so its word FIFO maps
# to two register-file macros.
PNR_MACRO_PARAMS := P=8 ADC_W=6 MLSE_BLOCK=8 MLSE_ACQ=10 MLSE_TB=9

.PHONY: pnr-macro
pnr-macro:
	$(MAKE) --no-print-directory pnr-tme_mlse BUILD_DIR=$(BUILD_DIR)/macro \
	  PNR_PARAMS_tme_mlse="$(PNR_MACRO_PARAMS)"
	@status=0; \
	$(MAKE) --no-print-directory pnr-equiv-tme_mlse BUILD_DIR=$(BUILD_DIR)/macro \
	  PNR_PARAMS_tme_mlse="$(PNR_MACRO_PARAMS)" || status=1; \
	python3 syn/pnr/layout_report.py $(BUILD_DIR)/macro/pnr tme_mlse || status=1; \
	exit $$status
