# ----------------------------------------------------------------------------
# formal.mk
# SymbiYosys proofs and covers of the LSU queues and pipes
# ----------------------------------------------------------------------------

FORMAL_DIR         := dv/formal
FORMAL_BUILD       := $(BUILD)/formal
FORMAL_JOBS        := lgh_sb lgh_coh_snoop lgh_coh_rspo lgh_mshr lgh_lq lgh_update_pipe lgh_lq_wmo \
                      lgh_way_pred
FORMAL_TASKS       := prove cover
FORMAL_LIMIT       := 1800

# An unreachable cover makes the solver show its absence at every depth,
# which can take far longer than finding a trace. Covers stop sooner.
FORMAL_COVER_LIMIT := 600

.PHONY: formal

formal: $(foreach job,$(FORMAL_JOBS),$(foreach task,$(FORMAL_TASKS),$(FORMAL_BUILD)/$(job)_$(task).status))
	@cat $^

# Files a job reads, from the [files] section of its .sby
formal_files = $(patsubst $(CURDIR)/%,%,$(abspath $(addprefix $(FORMAL_DIR)/,$(shell \
    awk '/^\[/ { files = ($$0 == "[files]"); next } files && NF && !/^#/ { print $$NF }' \
    $(FORMAL_DIR)/$(1).sby))))

$(foreach job,$(FORMAL_JOBS),$(eval \
    $(foreach task,$(FORMAL_TASKS),$(FORMAL_BUILD)/$(job)_$(task).status): $(call formal_files,$(job))))

# sby exits non-zero on a failed, undecided or erroneous proof, on a cover
# that is not reached, and timeout on a run past the limit. The status check
# also rejects anything but PASS. A cover task whose harness holds no cover
# statement passes in sby, so at least one reached cover is required.
define formal_run
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $@
	cd $(FORMAL_DIR) && timeout $(3) sby -f -d $(abspath $(FORMAL_BUILD))/$(1)_$(2) $(1).sby $(2)
	@grep -q "^PASS" $(FORMAL_BUILD)/$(1)_$(2)/status
	$(if $(filter cover,$(2)),@grep -q "Reached cover statement" $(FORMAL_BUILD)/$(1)_$(2)/logfile.txt)
	@echo "$(1) $(2): $$(cat $(FORMAL_BUILD)/$(1)_$(2)/status)" > $@
endef

$(FORMAL_BUILD)/%_prove.status: $(FORMAL_DIR)/%.sby
	$(call formal_run,$*,prove,$(FORMAL_LIMIT))

$(FORMAL_BUILD)/%_cover.status: $(FORMAL_DIR)/%.sby
	$(call formal_run,$*,cover,$(FORMAL_COVER_LIMIT))
