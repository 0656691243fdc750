# =============================================================================
# mutants.mk : mutant table runs and equivalence proofs
# =============================================================================

.PHONY: mutant-proofs

# Rows proved equivalent are not run again, so their proofs run first
mutants: mutant-proofs
	@python3 dv/mutants/run.py $(JOBS)

mutant-proofs:
	@python3 dv/mutants/prove.py

print-tests:
	@echo $(ALL_TESTS)
