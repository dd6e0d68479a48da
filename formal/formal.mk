# proofs of the LLR banks, scheduler, hypothesis iterator, dispatch, ring writer, reorder buffer, flip
# list, duplicate check, list stage pointers and list selection with SymbiYosys
FORMAL_DIR := $(BUILD)/formal
FORMAL_PROOFS := list hyp_sched list_ptr hyp_iter llr_buf dispatch ring_wr rob flip dup
FORMAL_JOBS ?= $(shell nproc)

# tasks of more than a minute of CPU time, longest first, ahead of the rest in the order of their files
FORMAL_LONGEST := list:prove_step list:prove_rise list:prove list:cover hyp_sched:prove list:prove_onto \
  list_ptr:prove

.PHONY: formal

# A task's limit counts from the start of its sby run, so every task is a run of its own, started only
# when a job is free. Its own work folder (-d) keeps the status database of one run away from another's
# removal under -f. One engine process at a time (-j 1) and one Yosys thread keep a task on one core,
# so FORMAL_JOBS tasks never load more cores than there are jobs.
formal_task = rm -rf $(FORMAL_DIR)/$$1_$$2 $(FORMAL_DIR)/$$1_$$2.rc; \
  YOSYS_MAX_THREADS=1 sby -f -j 1 -d $(FORMAL_DIR)/$$1_$$2 formal/$$1.sby $$2 > $(FORMAL_DIR)/$$1_$$2.log 2>&1; \
  echo $$? > $(FORMAL_DIR)/$$1_$$2.rc

# a task passes only on a PASS status with exit code 0, so FAIL, UNKNOWN, TIMEOUT, ERROR or a
# missing status fails the target
formal:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/tasks
	@for proof in $(FORMAL_PROOFS); do \
	  tasks=$$(sby --dumptasks formal/$$proof.sby) && [[ -n $$tasks ]] || { echo "$$proof: no tasks"; exit 1; }; \
	  printf "$$proof %s\n" $$tasks >> $(FORMAL_DIR)/tasks; \
	done
	@awk -v longest='$(FORMAL_LONGEST)' \
	  'BEGIN { count = split(longest, names, " "); for (i = 1; i <= count; i++) rank[names[i]] = i } \
	  { key = $$1 ":" $$2; print (key in rank ? rank[key] : count + NR), $$0 }' $(FORMAL_DIR)/tasks \
	  | sort -n | cut -d' ' -f2- > $(FORMAL_DIR)/order
	@xargs -P $(FORMAL_JOBS) -L 1 bash -c '$(formal_task)' formal_task < $(FORMAL_DIR)/order
	@failed=0; while read -r proof task; do \
	  work=$(FORMAL_DIR)/$${proof}_$$task; status=missing; \
	  read -r status _ 2>/dev/null < $$work/status || true; \
	  limit=$$(awk '$$1 == "timeout" { print $$2 }' $$work/config.sby 2>/dev/null || true); \
	  clock=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\))$$/\1/p' $$work.log 2>/dev/null || true); \
	  process=$$(sed -n 's/.*Elapsed process time.*(\([0-9]*\))$$/\1/p' $$work.log 2>/dev/null || true); \
	  printf '%-20s %-8s %5s s of %s s, %s s CPU\n' $${proof}_$$task "$$status" "$${clock:--}" "$${limit:-none}" \
	    "$${process:--}"; \
	  [[ $$status == PASS && $$(cat $$work.rc 2>/dev/null) == 0 ]] && continue; \
	  failed=1; \
	  if [[ ! -f $$work.log ]]; then echo "  no log in $$work.log"; \
	  elif ! sed -n '/Elapsed/d; s/.*\] summary: /  /p' $$work.log | grep .; then tail -n 1 $$work.log | sed 's/^/  /'; fi; \
	done < $(FORMAL_DIR)/order; [[ $$failed -eq 0 ]]
