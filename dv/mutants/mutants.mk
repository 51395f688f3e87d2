MUTANT_JOBS ?= 2

.PHONY: mutants mutants-full

# rows caught by unit tests, part of make ci
mutants:
	$(PYTHON) $(ROOT)/scripts/mutants.py run --scope unit --jobs $(MUTANT_JOBS)

# rows on the paths between units, each with its own top-level build
mutants-full:
	$(PYTHON) $(ROOT)/scripts/mutants.py run --scope top --jobs $(MUTANT_JOBS) --timeout 7200
