# Formal proofs with SymbiYosys

SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c

# Work folders go under build/ at the repository root
WORK := ../../build/formal

# Seconds one proof may take before it counts as failed
PROOF_TIMEOUT := 240

# Each entry names an sby file and one of its tasks
PROOFS := \
	dma_rd:outstanding \
	dma_rd:idle \
	dma_rd:credits \
	dma_rd:cover \
	dma_wr:outstanding \
	dma_wr:idle \
	dma_wr:buffer \
	dma_wr:cover \
	regs_queue:prove \
	regs_queue:cover \
	job_banks:prove \
	job_banks:cover \
	job_slots:prove \
	job_slots:cover \
	job_slots:prove_irc16 \
	job_slots:cover_irc16 \
	job_wslot:prove \
	job_wslot:cover \
	job_wslot:prove_irc16 \
	job_wslot:cover_irc16

# Keep solver temporaries short-pathed, because yosys-abc hangs on a long TMPDIR
export TMPDIR := /tmp

.PHONY: formal clean

formal:
	@mkdir -p $(WORK)
	@passed=0; failed=0; \
	for proof in $(PROOFS); do \
	  file=$${proof%%:*}; task=$${proof##*:}; dir=$(WORK)/$${file}_$${task}; \
	  mode=$$(sed -n "s/^$${task}: mode //p" $$file.sby); \
	  depth=$$(sed -n "s/^$${task}: depth //p" $$file.sby); \
	  case $$mode in \
	    prove) kind="unbounded, k-induction at k = $$depth" ;; \
	    bmc) kind="bounded, depth $$depth" ;; \
	    cover) kind="cover, depth $$depth" ;; \
	    *) kind="unknown mode" ;; \
	  esac; \
	  echo "formal: running $$file $$task ($$kind)"; \
	  start=$$SECONDS; \
	  if timeout $(PROOF_TIMEOUT) sby -f -d $$dir $$file.sby $$task > $$dir.log 2>&1; then rc=0; else rc=$$?; fi; \
	  status=$$(cat $$dir/status 2>/dev/null | cut -d' ' -f1 || true); \
	  seconds=$$((SECONDS - start)); \
	  if [ $$rc -eq 0 ] && [ "$$status" = PASS ] && [ "$$kind" != "unknown mode" ]; then \
	    passed=$$((passed + 1)); \
	    echo "formal: PASS $$file $$task ($$kind, $$seconds s)"; \
	  else \
	    failed=$$((failed + 1)); \
	    [ $$rc -eq 124 ] && status="timed out after $(PROOF_TIMEOUT) s"; \
	    echo "formal: FAIL $$file $$task ($$kind, $${status:-no status}, log in $$dir.log)"; \
	  fi; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

clean:
	rm -rf $(WORK)
