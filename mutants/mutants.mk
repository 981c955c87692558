# Planted one-line faults (deliberate test bugs), each applied to a copy of the tree

# Units whose share of the table runs: every unit, as the tests of each pass
MUTANT_UNITS ?= seg ibuf icred ltx lrx rob egrant pwr_csr

.PHONY: mutants mutants-draw

mutants:
	@scripts/run_mutants.sh mutants/table.tsv mutants/waivers.tsv $(BUILD) $(MUTANT_UNITS)

# Appends rows only; the table is committed before any run
mutants-draw:
	@scripts/draw_mutants.py mutants/table.tsv 30 lfa-mutants mutants/tests.map
