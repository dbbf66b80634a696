# Synthesis and layout targets
#
# Usage: make synth|pnr [DESIGN=l1c_top|<unit>] [GEOMETRY=reduced] [PNR_TARGET=finish|route|grt]
#        make pnr-table

SYN_SCRIPT := $(dir $(lastword $(MAKEFILE_LIST)))synth.sh
DESIGN ?= l1c_top
PNR_TARGET ?= finish
SYN_UNITS := l1c_link_rx l1c_tower_cal l1c_pileup l1c_window l1c_jet_finder \
  l1c_jet_sort l1c_cluster l1c_merge_sort l1c_energy_sums l1c_out_framer l1c_readout \
  l1c_spy l1c_ctrl

.PHONY: synth synth-units pnr pnr-units pnr-table

synth:
	$(SYN_SCRIPT) synth $(DESIGN)

synth-units:
	@failed=""; \
	for unit in $(SYN_UNITS); do \
	  $(SYN_SCRIPT) synth $$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "synth-units: FAIL:$$failed"; exit 1; fi; \
	echo "synth-units: PASS"

pnr:
	$(SYN_SCRIPT) pnr $(DESIGN) $(PNR_TARGET)

pnr-units:
	@for unit in $(SYN_UNITS); do \
	  $(SYN_SCRIPT) pnr $$unit $(PNR_TARGET) || exit 1; \
	done

# Table of the finished layouts in syn/pnr_units.txt, failing on any violation
pnr-table:
	python3 $(dir $(SYN_SCRIPT))pnr_table.py --output build/syn/pnr_table.md
