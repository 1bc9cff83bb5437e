# ============================================================================
# pnr_cls.mk
# Classifier layout target on the rules of pnr.mk
# ============================================================================

PNR_CLS_CONFIG ?= syn/pnr/cls_config.mk
PNR_CLS_DIR    ?= build/pnr_cls
PNR_CLS_UNITS  ?= cls_buf cls_parse cls_lookup cls_police cls_egress cls_regs

# Units whose second equivalence job couples the power-up of paired
# registers, as the dequeue unit's does
PNR_CLS_EQUIV_COUPLED ?= cls_lookup

# Each unit at full size, in a folder of its own, from the traffic manager's
# constraints and the classifier's settings. This file keys the equivalence
# step, since it holds the list above.
.PHONY: pnr-cls
pnr-cls:
	@$(MAKE) --no-print-directory pnr PNR_CONFIG=$(PNR_CLS_CONFIG) \
	    PNR_CONFIG_READS="syn/pnr/config.mk syn/pnr/macro_snap.tcl" PNR_EQUIV_READS=tools/pnr_cls.mk \
	    BQT_EQUIV_COUPLED="$(PNR_CLS_EQUIV_COUPLED)" PNR_DIR=$(PNR_CLS_DIR) PNR_UNITS="$(PNR_CLS_UNITS)"
