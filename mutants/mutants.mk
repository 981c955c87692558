# Planted one-line faults (deliberate test bugs), each applied to a copy of the tree

# Units whose share of the table runs in CI: those whose own tests pass and whose
# judging test builds within the CI budget
MUTANT_UNITS ?= icred rob egrant

.PHONY: mutants mutants-draw

mutants:
	@scripts/run_mutants.sh mutants/table.tsv mutants/waivers.tsv $(BUILD) $(MUTANT_UNITS)

# Appends rows only; the table is committed before any run
mutants-draw:
	@scripts/draw_mutants.py mutants/table.tsv 30 lfa-mutants mutants/tests.map
