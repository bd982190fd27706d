# surviving mutants proved equivalent to the RTL, each from its .eqy file
.PHONY: mutant-proofs
mutant-proofs:
	python3 dv/mutants/equivalence/prove.py --build $(abspath $(BUILD))/mutant-proofs
