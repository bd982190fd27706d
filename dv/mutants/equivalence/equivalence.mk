# surviving mutants proved equivalent to the RTL, each from its .eqy file
.PHONY: mutant-proofs
mutant-proofs:
	python3 dv/mutants/equivalence/prove.py --build $(abspath $(BUILD))/mutant-proofs

# one proof alone, in one process
MUTANT_PROOFS := $(sort $(basename $(notdir $(wildcard dv/mutants/equivalence/*.eqy))))
MUTANT_PROOF_TARGETS := $(addprefix mutant-proof-,$(MUTANT_PROOFS))

.PHONY: $(MUTANT_PROOF_TARGETS)
$(MUTANT_PROOF_TARGETS): mutant-proof-%:
	python3 dv/mutants/equivalence/prove.py --build $(abspath $(BUILD))/mutant-proofs --only '^$*$$' --jobs 1
