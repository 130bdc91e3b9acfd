# ============================================================================
# formal.mk : SymbiYosys proofs at the proof parameters
# ============================================================================

SBY         ?= sby
BUILD_DIR   ?= build
FORMAL_DIR  := $(BUILD_DIR)/formal
# One proof for each core of the half that the mutants leave, so that every
# proof has a core to itself and its time limit holds on any machine
FORMAL_JOBS ?= $(if $(TEST_JOBS),$(TEST_JOBS),1)

# ----------------------------------------------------------------------------
# Proofs and the task each one runs
# ----------------------------------------------------------------------------
# A prove task is decided by induction, with abc pdr or with k-induction in
# smtbmc as its .sby file sets. A bmc task is a bounded proof, and its depth
# is set in the .sby file. counter-once and tag-retire close by induction
# once their harnesses assert the invariants of the counter table and of the
# tag table. Their bounded tasks are left out, because the induction covers
# every depth, and are kept in the .sby files to replay a real trace.
FORMAL_PROOFS := locked-field bound-encrypted tag-fail counter-once tag-retire

FORMAL_TASK_locked-field    := prove
FORMAL_TASK_bound-encrypted := bmc
FORMAL_TASK_tag-fail        := bmc
FORMAL_TASK_counter-once    := prove
FORMAL_TASK_tag-retire      := prove

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

# Every proof runs even after one fails, and the summary fails on any task
# that did not end in PASS.
FORMAL_RUNS := $(foreach proof,$(FORMAL_PROOFS),$(foreach task,$(FORMAL_TASK_$(proof)),\
               $(FORMAL_DIR)/$(subst -,_,$(proof))_$(task)))

formal:
	@rm -rf $(FORMAL_RUNS)
	@$(MAKE) --no-print-directory -k $(addprefix formal-,$(FORMAL_PROOFS)); \
	$(PYTHON) scripts/formal_summary.py $(FORMAL_RUNS)

# sby exits non-zero unless the task ends in PASS, so a failed, undecided or
# timed-out proof fails its target.
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_DIR)
	$(SBY) -f formal/$(subst -,_,$*).sby --prefix $(FORMAL_DIR)/$(subst -,_,$*) $(FORMAL_TASK_$*)
