# =============================================================================
# mutants.mk : mutant table runs and equivalence proofs
# =============================================================================

.PHONY: mutant-proofs

# Rows proved equivalent are not run again, so their proofs run first
mutants: mutant-proofs
	@python3 dv/mutants/run.py $(JOBS)

# M33 is killed by the tests, so the proof of M38 must fail on it
mutant-proofs:
	@python3 dv/mutants/prove.py
	@python3 dv/mutants/prove.py --control M33 M38

print-tests:
	@echo $(ALL_TESTS)
