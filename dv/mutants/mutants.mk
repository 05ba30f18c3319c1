# Formal checks of the mutant rows that no simulation can see

MUTANT_PROOFS := M21 M35 M58 M60

.PHONY: mutant-proofs

mutant-proofs:
	@echo "mutants: formal checks of $(MUTANT_PROOFS) into $(BUILD)/mutants/proofs"
	$(PYTHON) dv/mutants/prove.py --out $(BUILD)/mutants/proofs $(MUTANT_PROOFS)
