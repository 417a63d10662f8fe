# Mutant runs

.PHONY: mutants

mutants:
	python3 dv/mutants/run.py --table dv/mutants/mutants.tsv --units dv/mutants/units.txt
