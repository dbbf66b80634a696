# Synthesis and layout targets
#
# Usage: make synth|pnr [DESIGN=l1c_top|<unit>|<part>] [PARAMS="<name> <value> ..."]
#          [GEOMETRY=reduced] [PNR_TARGET=finish|route|grt]
#        make pnr-table | gls
#
# make synth of l1c_top synthesizes every stale unit, links the unit netlists
# under the top and times the whole. SYN_REUSE_FROM=<checkout> takes unit
# results from another checkout whose inputs are the same.
#
# make pnr of l1c_top lays out every unit and part in syn/pnr_units.txt, at the
# geometry it names, several at a time within PNR_MEMORY_GB (85% of the
# machine's memory unless set) and PNR_CORES (all cores unless set), and then
# fails on any layout that the layout table finds missing or in violation.

SYN_SCRIPT := $(dir $(lastword $(MAKEFILE_LIST)))synth.sh
SYN_TOP_SCRIPT := $(dir $(lastword $(MAKEFILE_LIST)))top.sh
DESIGN ?= l1c_top
PNR_TARGET ?= finish
PNR_MEMORY_GB ?=
PNR_CORES ?=

# Hand the part parameters to the single-design runs only
PARAMS ?=
unexport PARAMS

SYN_UNITS := l1c_link_rx l1c_tower_cal l1c_pileup l1c_window l1c_jet_finder \
  l1c_jet_sort l1c_cluster l1c_merge_sort l1c_energy_sums l1c_out_framer l1c_readout \
  l1c_spy l1c_ctrl

.PHONY: synth synth-units pnr pnr-table

synth:
ifeq ($(DESIGN),l1c_top)
	@test -z "$(PARAMS)" || { echo "synth: FAIL, l1c_top takes no PARAMS"; exit 1; }
	@test "$(GEOMETRY)" != reduced || { echo "synth: FAIL, l1c_top is synthesized at full size only"; exit 1; }
	$(SYN_TOP_SCRIPT) $(SYN_UNITS)
else
	PARAMS="$(PARAMS)" $(SYN_SCRIPT) synth $(DESIGN)
endif

synth-units:
	@failed=""; \
	for unit in $(SYN_UNITS); do \
	  $(SYN_SCRIPT) synth $$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "synth-units: FAIL:$$failed"; exit 1; fi; \
	echo "synth-units: PASS"

pnr:
ifeq ($(DESIGN),l1c_top)
	@test -z "$(PARAMS)" || { echo "pnr: FAIL, l1c_top takes no PARAMS"; exit 1; }
	@test "$(GEOMETRY)" != reduced || { echo "pnr: FAIL, l1c_top takes each layout's geometry from syn/pnr_units.txt"; exit 1; }
	@test "$(PNR_TARGET)" = finish || { echo "pnr: FAIL, l1c_top runs every layout to finish"; exit 1; }
	python3 $(dir $(SYN_SCRIPT))pnr_all.py --require $(SYN_UNITS) \
	  $(if $(PNR_MEMORY_GB),--memory-gb $(PNR_MEMORY_GB)) $(if $(PNR_CORES),--cores $(PNR_CORES))
else
	PARAMS="$(PARAMS)" $(SYN_SCRIPT) pnr $(DESIGN) $(PNR_TARGET)
endif

# Table of the finished layouts in syn/pnr_units.txt, failing on any violation
pnr-table:
	python3 $(dir $(SYN_SCRIPT))pnr_table.py --output build/syn/pnr_table.md

# Gate-level runs of the netlist that make synth left
GLS_MODE ?= all

.PHONY: gls
gls:
	@GLS_VFLAGS="$(GLS_VFLAGS_BASE)" GLS_MODEL_SRC="$(MODEL_DPI_SRC)" GLS_RUNTIME_FLAGS="$(RUNTIME_FLAGS)" \
		bash dv/gls/gls.sh $(GLS_MODE)
