# proofs of the LLR banks, scheduler, hypothesis iterator, dispatch, ring writer, reorder buffer, flip
# list, duplicate check, list stage pointers and list selection with SymbiYosys
FORMAL_DIR := $(BUILD)/formal
FORMAL_PROOFS := list hyp_sched list_ptr hyp_iter llr_buf dispatch ring_wr rob flip dup
FORMAL_JOBS ?= 2
FORMAL_LANES ?= 2

# the list selection runs its long tasks first on four jobs of its own
FORMAL_JOBS_list ?= 4
FORMAL_FIRST_list := cover prove_step prove_rise prove

.PHONY: formal

# The task limit of a proof counts from the start of the whole proof, so a task that waits for a job
# uses up its limit. Each proof therefore has jobs of its own, and the proofs are started longest
# first in FORMAL_LANES lanes. Named first tasks go ahead of the rest of the file's tasks.
formal_tasks = $(if $(FORMAL_FIRST_$(1)),$(FORMAL_FIRST_$(1)) $(filter-out $(FORMAL_FIRST_$(1)),$(shell \
  sed -n '/^\[tasks\]/,/^\[/p' formal/$(1).sby | awk 'NF && $$1 !~ /^(\[|\043)/ {print $$1}')))
formal_run = sby -f -j $(or $(FORMAL_JOBS_$(1)),$(FORMAL_JOBS)) --prefix $(FORMAL_DIR)/$(1) \
  formal/$(1).sby $(formal_tasks) > $(FORMAL_DIR)/$(1).log 2>&1; echo $$? > $(FORMAL_DIR)/$(1).rc

# every task of a proof must end in PASS; FAIL, UNKNOWN, TIMEOUT and ERROR all fail the target
formal:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(foreach proof,$(FORMAL_PROOFS),$(FORMAL_DIR)/$(proof).rc)
	@printf '%s\0' $(foreach proof,$(FORMAL_PROOFS),'$(call formal_run,$(proof))') \
	  | xargs -0 -P $(FORMAL_LANES) -I{} bash -c {}
	@failed=0; for proof in $(FORMAL_PROOFS); do \
	  [[ $$(cat $(FORMAL_DIR)/$$proof.rc 2>/dev/null) == 0 ]] || failed=1; \
	  grep -hE '\] DONE|failed assertion|unreached cover|counterexample trace' \
	    $(FORMAL_DIR)/$$proof.log | sed 's/^SBY [0-9:]* //' || true; \
	  if ! grep -q '\] DONE' $(FORMAL_DIR)/$$proof.log; then echo "$$proof: no result"; failed=1; fi; \
	done; [[ $$failed -eq 0 ]]
