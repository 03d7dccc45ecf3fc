# =============================================================================
# mutants.mk : deliberate test bugs (mutants) applied to copies of the tree
# =============================================================================

MUTANT_UNITS ?=

.PHONY: mutants mutants-search mutants-equiv

# Every row of the table for the listed units, each on its own copy
mutants:
	bash dv/mutants/run.sh $(MUTANT_UNITS)

# Every row against the search list, fastest test first, to find the test
# that kills it
mutants-search:
	MUTANT_SEARCH=dv/mutants/search.list bash dv/mutants/run.sh $(MUTANT_UNITS)

# Equivalence proofs of survivors, each passing proof recorded in
# dv/mutants/equiv/proved.list
mutants-equiv:
	EQUIV_RECORD=1 bash dv/mutants/equiv.sh
