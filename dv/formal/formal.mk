# ----------------------------------------------------------------------------
# formal.mk
# SymbiYosys proofs of the LSU queues and pipes
# ----------------------------------------------------------------------------

FORMAL_DIR   := dv/formal
FORMAL_BUILD := build/formal
FORMAL_JOBS  := lgh_sb lgh_coh_snoop lgh_coh_rspo lgh_mshr lgh_lq lgh_update_pipe lgh_lq_wmo
FORMAL_LIMIT := 1800

.PHONY: formal

formal: $(addprefix $(FORMAL_BUILD)/,$(addsuffix .status,$(FORMAL_JOBS)))
	@cat $^

# sby exits non-zero on a failed, undecided or erroneous proof and timeout on
# a run past the limit. The status check also rejects anything but PASS.
$(FORMAL_BUILD)/%.status: $(FORMAL_DIR)/%.sby $(wildcard $(FORMAL_DIR)/*_fv.sv) $(wildcard rtl/*.sv)
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $@
	cd $(FORMAL_DIR) && timeout $(FORMAL_LIMIT) sby -f -d $(abspath $(FORMAL_BUILD))/$* $*.sby
	@grep -q "^PASS" $(FORMAL_BUILD)/$*/status
	@echo "$*: $$(cat $(FORMAL_BUILD)/$*/status)" > $@
