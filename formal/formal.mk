# proofs of the LLR banks, scheduler, hypothesis iterator, dispatch, ring writer, reorder buffer, flip
# list, duplicate check, list stage pointers and list selection with SymbiYosys
FORMAL_DIR := $(BUILD)/formal
FORMAL_PROOFS := llr_buf hyp_sched hyp_iter dispatch ring_wr rob flip dup list_ptr list
FORMAL_JOBS ?= 2

.PHONY: formal

# every task of a proof must end in PASS; FAIL, UNKNOWN, TIMEOUT and ERROR all fail the target
formal:
	@mkdir -p $(FORMAL_DIR)
	@failed=0; for proof in $(FORMAL_PROOFS); do \
	  sby -f -j $(FORMAL_JOBS) --prefix $(FORMAL_DIR)/$$proof formal/$$proof.sby \
	    > $(FORMAL_DIR)/$$proof.log 2>&1 || failed=1; \
	  grep -hE '\] DONE|failed assertion|unreached cover|counterexample trace' \
	    $(FORMAL_DIR)/$$proof.log | sed 's/^SBY [0-9:]* //' || true; \
	  if ! grep -q '\] DONE' $(FORMAL_DIR)/$$proof.log; then echo "$$proof: no result"; failed=1; fi; \
	done; [[ $$failed -eq 0 ]]
